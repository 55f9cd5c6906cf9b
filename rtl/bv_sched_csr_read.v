module bv_sched_csr_read (
    sel_id,
    sel_build,
    sel_err_status,
    sel_err_enable,
    sel_ctrl,
    sel_pause_incr,
    sel_overhead,
    sel_outstanding,
    sel_node_cfg,
    sel_node_quantum,
    sel_node_deficit,
    sel_queue_cfg,
    sel_queue_quantum,
    sel_queue_shape,
    sel_queue_rate,
    sel_queue_burst,
    sel_queue_count,
    sel_queue_deficit,
    sel_queue_tokens,
    sel_queue_tokens_frac,
    sel_queue_pause,
    port_hot,
    node_hot,
    queue_hot,
    err_status,
    err_enable,
    cfg_port_enable,
    cfg_pause_incr,
    cfg_overhead,
    cfg_node_strict,
    cfg_node_quantum,
    cfg_queue_strict,
    cfg_queue_node,
    cfg_queue_quantum,
    cfg_shape_en,
    cfg_rate,
    cfg_burst,
    backlog_count,
    arb_queue_deficit,
    arb_node_deficit,
    shaper_tokens,
    pause_timer,
    arb_outstanding,
    rd_data
);

  parameter NUM_PORTS = 4;
  parameter NUM_PRIOS = 8;
  parameter NUM_CELLS = 16384;

  `include "bv_sched_defs.vh"
  `include "bv_sched_widths.vh"

  localparam NUM_NODE_REGS = NUM_PORTS * NUM_NODES;
  localparam TOKEN_INT_W = TOKEN_W - FRAC_W;

  // build register
  localparam [31:0] PORTS_VALUE = NUM_PORTS;
  localparam [31:0] PRIOS_VALUE = NUM_PRIOS;
  localparam [31:0] CNT_W_VALUE = CNT_W;
  localparam [31:0] CELLS_VALUE = NUM_CELLS >> 8;
  localparam [APB_DATA_W-1:0] BUILD_VALUE = (PORTS_VALUE << BUILD_PORTS_LSB)
      | (PRIOS_VALUE << BUILD_PRIOS_LSB) | (CNT_W_VALUE << BUILD_CNT_W_LSB)
      | (CELLS_VALUE << BUILD_CELLS_LSB);

  input sel_id;
  input sel_build;
  input sel_err_status;
  input sel_err_enable;
  input sel_ctrl;
  input sel_pause_incr;
  input sel_overhead;
  input sel_outstanding;
  input sel_node_cfg;
  input sel_node_quantum;
  input sel_node_deficit;
  input sel_queue_cfg;
  input sel_queue_quantum;
  input sel_queue_shape;
  input sel_queue_rate;
  input sel_queue_burst;
  input sel_queue_count;
  input sel_queue_deficit;
  input sel_queue_tokens;
  input sel_queue_tokens_frac;
  input sel_queue_pause;
  input [NUM_PORTS-1:0] port_hot;
  input [NUM_NODES-1:0] node_hot;
  input [NUM_PRIOS-1:0] queue_hot;
  input [ERR_W-1:0] err_status;
  input [ERR_W-1:0] err_enable;
  input [NUM_PORTS-1:0] cfg_port_enable;
  input [NUM_PORTS*INCR_W-1:0] cfg_pause_incr;
  input [NUM_PORTS*OVERHEAD_W-1:0] cfg_overhead;
  input [NUM_NODE_REGS-1:0] cfg_node_strict;
  input [NUM_NODE_REGS*QUANTUM_W-1:0] cfg_node_quantum;
  input [NUM_QUEUES-1:0] cfg_queue_strict;
  input [NUM_QUEUES*NODE_W-1:0] cfg_queue_node;
  input [NUM_QUEUES*QUANTUM_W-1:0] cfg_queue_quantum;
  input [NUM_QUEUES-1:0] cfg_shape_en;
  input [NUM_QUEUES*RATE_W-1:0] cfg_rate;
  input [NUM_QUEUES*BURST_W-1:0] cfg_burst;
  input [NUM_QUEUES*CNT_W-1:0] backlog_count;
  input [NUM_QUEUES*DEFICIT_W-1:0] arb_queue_deficit;
  input [NUM_NODE_REGS*DEFICIT_W-1:0] arb_node_deficit;
  input [NUM_QUEUES*TOKEN_W-1:0] shaper_tokens;
  input [NUM_QUEUES*PAUSE_W-1:0] pause_timer;
  input [NUM_PORTS*OUT_CNT_W-1:0] arb_outstanding;
  output [APB_DATA_W-1:0] rd_data;

  // one-hot selects of the node and queue blocks
  wire [NUM_NODE_REGS-1:0] node_reg_hot;
  wire [NUM_QUEUES-1:0] queue_reg_hot;

  genvar port;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
      assign node_reg_hot[port*NUM_NODES+:NUM_NODES]  = {NUM_NODES{port_hot[port]}} & node_hot;
      assign queue_reg_hot[port*NUM_PRIOS+:NUM_PRIOS] = {NUM_PRIOS{port_hot[port]}} & queue_hot;
    end
  endgenerate

  // and-or muxes over one-hot selects
  reg port_enable;
  reg [INCR_W-1:0] port_pause_incr;
  reg [OVERHEAD_W-1:0] port_overhead;
  reg [OUT_CNT_W-1:0] port_outstanding;
  integer i;

  always @(*) begin
    port_enable = 1'b0;
    port_pause_incr = {INCR_W{1'b0}};
    port_overhead = {OVERHEAD_W{1'b0}};
    port_outstanding = {OUT_CNT_W{1'b0}};
    for (i = 0; i < NUM_PORTS; i = i + 1) begin
      port_enable = port_enable | (cfg_port_enable[i] & port_hot[i]);
      port_pause_incr = port_pause_incr | (cfg_pause_incr[i*INCR_W+:INCR_W] & {INCR_W{port_hot[i]}});
      port_overhead = port_overhead
          | (cfg_overhead[i*OVERHEAD_W+:OVERHEAD_W] & {OVERHEAD_W{port_hot[i]}});
      port_outstanding = port_outstanding
          | (arb_outstanding[i*OUT_CNT_W+:OUT_CNT_W] & {OUT_CNT_W{port_hot[i]}});
    end
  end

  reg node_strict;
  reg [QUANTUM_W-1:0] node_quantum;
  reg [DEFICIT_W-1:0] node_deficit;
  integer j;

  always @(*) begin
    node_strict  = 1'b0;
    node_quantum = {QUANTUM_W{1'b0}};
    node_deficit = {DEFICIT_W{1'b0}};
    for (j = 0; j < NUM_NODE_REGS; j = j + 1) begin
      node_strict = node_strict | (cfg_node_strict[j] & node_reg_hot[j]);
      node_quantum = node_quantum
          | (cfg_node_quantum[j*QUANTUM_W+:QUANTUM_W] & {QUANTUM_W{node_reg_hot[j]}});
      node_deficit = node_deficit
          | (arb_node_deficit[j*DEFICIT_W+:DEFICIT_W] & {DEFICIT_W{node_reg_hot[j]}});
    end
  end

  reg queue_strict;
  reg [NODE_W-1:0] queue_node;
  reg [QUANTUM_W-1:0] queue_quantum;
  reg queue_shape_en;
  reg [RATE_W-1:0] queue_rate;
  reg [BURST_W-1:0] queue_burst;
  reg [CNT_W-1:0] queue_count;
  reg [DEFICIT_W-1:0] queue_deficit;
  reg [TOKEN_W-1:0] queue_tokens;
  reg [PAUSE_W-1:0] queue_pause;
  integer k;

  always @(*) begin
    queue_strict = 1'b0;
    queue_node = {NODE_W{1'b0}};
    queue_quantum = {QUANTUM_W{1'b0}};
    queue_shape_en = 1'b0;
    queue_rate = {RATE_W{1'b0}};
    queue_burst = {BURST_W{1'b0}};
    queue_count = {CNT_W{1'b0}};
    queue_deficit = {DEFICIT_W{1'b0}};
    queue_tokens = {TOKEN_W{1'b0}};
    queue_pause = {PAUSE_W{1'b0}};
    for (k = 0; k < NUM_QUEUES; k = k + 1) begin
      queue_strict = queue_strict | (cfg_queue_strict[k] & queue_reg_hot[k]);
      queue_node = queue_node | (cfg_queue_node[k*NODE_W+:NODE_W] & {NODE_W{queue_reg_hot[k]}});
      queue_quantum = queue_quantum
          | (cfg_queue_quantum[k*QUANTUM_W+:QUANTUM_W] & {QUANTUM_W{queue_reg_hot[k]}});
      queue_shape_en = queue_shape_en | (cfg_shape_en[k] & queue_reg_hot[k]);
      queue_rate = queue_rate | (cfg_rate[k*RATE_W+:RATE_W] & {RATE_W{queue_reg_hot[k]}});
      queue_burst = queue_burst | (cfg_burst[k*BURST_W+:BURST_W] & {BURST_W{queue_reg_hot[k]}});
      queue_count = queue_count | (backlog_count[k*CNT_W+:CNT_W] & {CNT_W{queue_reg_hot[k]}});
      queue_deficit = queue_deficit
          | (arb_queue_deficit[k*DEFICIT_W+:DEFICIT_W] & {DEFICIT_W{queue_reg_hot[k]}});
      queue_tokens = queue_tokens
          | (shaper_tokens[k*TOKEN_W+:TOKEN_W] & {TOKEN_W{queue_reg_hot[k]}});
      queue_pause = queue_pause | (pause_timer[k*PAUSE_W+:PAUSE_W] & {PAUSE_W{queue_reg_hot[k]}});
    end
  end

  // register words
  wire [APB_DATA_W-1:0] queue_cfg_word;

  assign queue_cfg_word = {
    {(APB_DATA_W - QUEUE_CFG_NODE_LSB - NODE_W) {1'b0}},
    queue_node,
    {(QUEUE_CFG_NODE_LSB - QUEUE_CFG_STRICT_BIT - 1) {1'b0}},
    queue_strict
  };

  // sign-extended words
  wire [APB_DATA_W-1:0] node_deficit_word;
  wire [APB_DATA_W-1:0] queue_deficit_word;
  wire [APB_DATA_W-1:0] queue_tokens_word;

  assign node_deficit_word = {{(APB_DATA_W - DEFICIT_W) {node_deficit[DEFICIT_W-1]}}, node_deficit};
  assign queue_deficit_word = {
    {(APB_DATA_W - DEFICIT_W) {queue_deficit[DEFICIT_W-1]}}, queue_deficit
  };
  assign queue_tokens_word = {
    {(APB_DATA_W - TOKEN_INT_W) {queue_tokens[TOKEN_W-1]}}, queue_tokens[TOKEN_W-1:FRAC_W]
  };

  // final select
  assign rd_data = ({APB_DATA_W{sel_id}} & ID_VALUE)
      | ({APB_DATA_W{sel_build}} & BUILD_VALUE)
      | ({APB_DATA_W{sel_err_status}} & {{(APB_DATA_W - ERR_W) {1'b0}}, err_status})
      | ({APB_DATA_W{sel_err_enable}} & {{(APB_DATA_W - ERR_W) {1'b0}}, err_enable})
      | ({APB_DATA_W{sel_ctrl}} & {{(APB_DATA_W - 1) {1'b0}}, port_enable})
      | ({APB_DATA_W{sel_pause_incr}} & {{(APB_DATA_W - INCR_W) {1'b0}}, port_pause_incr})
      | ({APB_DATA_W{sel_overhead}} & {{(APB_DATA_W - OVERHEAD_W) {1'b0}}, port_overhead})
      | ({APB_DATA_W{sel_outstanding}} & {{(APB_DATA_W - OUT_CNT_W) {1'b0}}, port_outstanding})
      | ({APB_DATA_W{sel_node_cfg}} & {{(APB_DATA_W - 1) {1'b0}}, node_strict})
      | ({APB_DATA_W{sel_node_quantum}} & {{(APB_DATA_W - QUANTUM_W) {1'b0}}, node_quantum})
      | ({APB_DATA_W{sel_node_deficit}} & node_deficit_word)
      | ({APB_DATA_W{sel_queue_cfg}} & queue_cfg_word)
      | ({APB_DATA_W{sel_queue_quantum}} & {{(APB_DATA_W - QUANTUM_W) {1'b0}}, queue_quantum})
      | ({APB_DATA_W{sel_queue_shape}} & {{(APB_DATA_W - 1) {1'b0}}, queue_shape_en})
      | ({APB_DATA_W{sel_queue_rate}} & {{(APB_DATA_W - RATE_W) {1'b0}}, queue_rate})
      | ({APB_DATA_W{sel_queue_burst}} & {{(APB_DATA_W - BURST_W) {1'b0}}, queue_burst})
      | ({APB_DATA_W{sel_queue_count}} & {{(APB_DATA_W - CNT_W) {1'b0}}, queue_count})
      | ({APB_DATA_W{sel_queue_deficit}} & queue_deficit_word)
      | ({APB_DATA_W{sel_queue_tokens}} & queue_tokens_word)
      | ({APB_DATA_W{sel_queue_tokens_frac}} & {{(APB_DATA_W - FRAC_W) {1'b0}}, queue_tokens[FRAC_W-1:0]})
      | ({APB_DATA_W{sel_queue_pause}} & {{(APB_DATA_W - PAUSE_W) {1'b0}}, queue_pause});

endmodule
