module bv_sched_csr (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    prdata,
    pready,
    pslverr,
    irq,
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
    csr_pause_clear,
    backlog_count,
    arb_queue_deficit,
    arb_node_deficit,
    shaper_tokens,
    pause_timer,
    arb_outstanding,
    backlog_err_range,
    backlog_err_overflow,
    arb_err_rpt_empty,
    arb_err_rpt_zero
);

  parameter NUM_PORTS = 4;
  parameter NUM_PRIOS = 8;
  parameter NUM_CELLS = 16384;

  `include "bv_sched_defs.vh"
  `include "bv_sched_widths.vh"

  localparam BYTE_W = 8;
  localparam STRB_W = APB_DATA_W / BYTE_W;

  // the address map has room for 8 ports of 8 queues in every build
  localparam MAP_PORTS = 1 << PORT_W;
  localparam MAP_QUEUES = 1 << QUEUE_W;

  // register windows
  localparam PORT_SHIFT = $clog2(PORT_STRIDE);
  localparam NODE_SHIFT = $clog2(NODE_STRIDE);
  localparam QUEUE_SHIFT = $clog2(QUEUE_STRIDE);
  localparam [APB_ADDR_W-1:0] GLOBAL_MASK = REG_PORT_BASE - 1;
  localparam [APB_ADDR_W-1:0] PORT_MASK = MAP_PORTS * PORT_STRIDE - 1;
  localparam [APB_ADDR_W-1:0] NODE_MASK = MAP_PORTS * NUM_NODES * NODE_STRIDE - 1;
  localparam [APB_ADDR_W-1:0] QUEUE_MASK = MAP_PORTS * MAP_QUEUES * QUEUE_STRIDE - 1;

  // present ports and queues
  localparam [31:0] PORT_PRESENT_VALUE = (1 << NUM_PORTS) - 1;
  localparam [31:0] QUEUE_PRESENT_VALUE = (1 << NUM_PRIOS) - 1;
  localparam [MAP_PORTS-1:0] PORT_PRESENT = PORT_PRESENT_VALUE[MAP_PORTS-1:0];
  localparam [MAP_QUEUES-1:0] QUEUE_PRESENT = QUEUE_PRESENT_VALUE[MAP_QUEUES-1:0];
  localparam [MAP_PORTS-1:0] PORT_FIRST = 1;
  localparam [MAP_QUEUES-1:0] QUEUE_FIRST = 1;
  localparam [NUM_NODES-1:0] NODE_FIRST = 1;

  // register selects, the writable registers first
  localparam SEL_ERR_STATUS = 0;
  localparam SEL_ERR_ENABLE = 1;
  localparam SEL_CTRL = 2;
  localparam SEL_PAUSE_INCR = 3;
  localparam SEL_OVERHEAD = 4;
  localparam SEL_PAUSE_CLEAR = 5;
  localparam SEL_NODE_CFG = 6;
  localparam SEL_NODE_QUANTUM = 7;
  localparam SEL_QUEUE_CFG = 8;
  localparam SEL_QUEUE_QUANTUM = 9;
  localparam SEL_QUEUE_SHAPE = 10;
  localparam SEL_QUEUE_RATE = 11;
  localparam SEL_QUEUE_BURST = 12;
  localparam SEL_ID = 13;
  localparam SEL_BUILD = 14;
  localparam SEL_OUTSTANDING = 15;
  localparam SEL_NODE_DEFICIT = 16;
  localparam SEL_QUEUE_COUNT = 17;
  localparam SEL_QUEUE_DEFICIT = 18;
  localparam SEL_QUEUE_TOKENS = 19;
  localparam SEL_QUEUE_TOKENS_FRAC = 20;
  localparam SEL_QUEUE_PAUSE = 21;
  localparam SEL_W = 22;
  localparam WRITE_SEL_W = 13;

  localparam [SEL_W-1:0] SEL_READ_ONLY = {{(SEL_W - WRITE_SEL_W) {1'b1}}, {WRITE_SEL_W{1'b0}}};
  localparam [SEL_W-1:0] SEL_LOCKED = (1 << SEL_NODE_CFG) | (1 << SEL_QUEUE_CFG);
  localparam [SEL_W-1:0] SEL_QUANTUM = (1 << SEL_NODE_QUANTUM) | (1 << SEL_QUEUE_QUANTUM);

  // write data width
  localparam WR_DATA_W = RATE_W;

  input clk;
  input rst_n;
  input psel;
  input penable;
  input pwrite;
  input [APB_ADDR_W-1:0] paddr;
  input [APB_DATA_W-1:0] pwdata;
  input [STRB_W-1:0] pstrb;
  output reg [APB_DATA_W-1:0] prdata;
  output reg pready;
  output reg pslverr;
  output irq;
  output reg [NUM_PORTS-1:0] cfg_port_enable;
  output reg [NUM_PORTS*INCR_W-1:0] cfg_pause_incr;
  output reg [NUM_PORTS*OVERHEAD_W-1:0] cfg_overhead;
  output reg [NUM_PORTS*NUM_NODES-1:0] cfg_node_strict;
  output reg [NUM_PORTS*NUM_NODES*QUANTUM_W-1:0] cfg_node_quantum;
  output reg [NUM_QUEUES-1:0] cfg_queue_strict;
  output reg [NUM_QUEUES*NODE_W-1:0] cfg_queue_node;
  output reg [NUM_QUEUES*QUANTUM_W-1:0] cfg_queue_quantum;
  output reg [NUM_QUEUES-1:0] cfg_shape_en;
  output reg [NUM_QUEUES*RATE_W-1:0] cfg_rate;
  output reg [NUM_QUEUES*BURST_W-1:0] cfg_burst;
  output [NUM_QUEUES-1:0] csr_pause_clear;
  input [NUM_QUEUES*CNT_W-1:0] backlog_count;
  input [NUM_QUEUES*DEFICIT_W-1:0] arb_queue_deficit;
  input [NUM_PORTS*NUM_NODES*DEFICIT_W-1:0] arb_node_deficit;
  input [NUM_QUEUES*TOKEN_W-1:0] shaper_tokens;
  input [NUM_QUEUES*PAUSE_W-1:0] pause_timer;
  input [NUM_PORTS*OUT_CNT_W-1:0] arb_outstanding;
  input backlog_err_range;
  input backlog_err_overflow;
  input [NUM_PORTS-1:0] arb_err_rpt_empty;
  input [NUM_PORTS-1:0] arb_err_rpt_zero;

  // access phase
  wire access_first;

  assign access_first = psel && penable && !pready;

  // address windows
  wire dec_misaligned;
  wire dec_in_global;
  wire dec_in_port;
  wire dec_in_node;
  wire dec_in_queue;

  assign dec_misaligned = |paddr[1:0];
  assign dec_in_global = (paddr & ~GLOBAL_MASK) == {APB_ADDR_W{1'b0}};
  assign dec_in_port = (paddr & ~PORT_MASK) == REG_PORT_BASE;
  assign dec_in_node = (paddr & ~NODE_MASK) == REG_NODE_BASE;
  assign dec_in_queue = (paddr & ~QUEUE_MASK) == REG_QUEUE_BASE;

  // offsets inside the windows
  wire [APB_ADDR_W-1:0] dec_global_offset;
  wire [APB_ADDR_W-1:0] dec_port_offset;
  wire [APB_ADDR_W-1:0] dec_node_offset;
  wire [APB_ADDR_W-1:0] dec_queue_offset;

  assign dec_global_offset = paddr & GLOBAL_MASK;
  assign dec_port_offset   = {{(APB_ADDR_W - PORT_SHIFT) {1'b0}}, paddr[PORT_SHIFT-1:0]};
  assign dec_node_offset   = {{(APB_ADDR_W - NODE_SHIFT) {1'b0}}, paddr[NODE_SHIFT-1:0]};
  assign dec_queue_offset  = {{(APB_ADDR_W - QUEUE_SHIFT) {1'b0}}, paddr[QUEUE_SHIFT-1:0]};

  // register select
  wire [SEL_W-1:0] dec_sel;

  assign dec_sel[SEL_ID] = dec_in_global && (dec_global_offset == REG_ID);
  assign dec_sel[SEL_BUILD] = dec_in_global && (dec_global_offset == REG_BUILD);
  assign dec_sel[SEL_ERR_STATUS] = dec_in_global && (dec_global_offset == REG_ERR_STATUS);
  assign dec_sel[SEL_ERR_ENABLE] = dec_in_global && (dec_global_offset == REG_ERR_ENABLE);
  assign dec_sel[SEL_CTRL] = dec_in_port && (dec_port_offset == PORT_CTRL);
  assign dec_sel[SEL_PAUSE_INCR] = dec_in_port && (dec_port_offset == PORT_PAUSE_INCR);
  assign dec_sel[SEL_OVERHEAD] = dec_in_port && (dec_port_offset == PORT_OVERHEAD);
  assign dec_sel[SEL_PAUSE_CLEAR] = dec_in_port && (dec_port_offset == PORT_PAUSE_CLEAR);
  assign dec_sel[SEL_OUTSTANDING] = dec_in_port && (dec_port_offset == PORT_OUTSTANDING);
  assign dec_sel[SEL_NODE_CFG] = dec_in_node && (dec_node_offset == NODE_CFG);
  assign dec_sel[SEL_NODE_QUANTUM] = dec_in_node && (dec_node_offset == NODE_QUANTUM);
  assign dec_sel[SEL_NODE_DEFICIT] = dec_in_node && (dec_node_offset == NODE_DEFICIT);
  assign dec_sel[SEL_QUEUE_CFG] = dec_in_queue && (dec_queue_offset == QUEUE_CFG);
  assign dec_sel[SEL_QUEUE_QUANTUM] = dec_in_queue && (dec_queue_offset == QUEUE_QUANTUM);
  assign dec_sel[SEL_QUEUE_SHAPE] = dec_in_queue && (dec_queue_offset == QUEUE_SHAPE);
  assign dec_sel[SEL_QUEUE_RATE] = dec_in_queue && (dec_queue_offset == QUEUE_RATE);
  assign dec_sel[SEL_QUEUE_BURST] = dec_in_queue && (dec_queue_offset == QUEUE_BURST);
  assign dec_sel[SEL_QUEUE_COUNT] = dec_in_queue && (dec_queue_offset == QUEUE_COUNT);
  assign dec_sel[SEL_QUEUE_DEFICIT] = dec_in_queue && (dec_queue_offset == QUEUE_DEFICIT);
  assign dec_sel[SEL_QUEUE_TOKENS] = dec_in_queue && (dec_queue_offset == QUEUE_TOKENS);
  assign dec_sel[SEL_QUEUE_TOKENS_FRAC] = dec_in_queue && (dec_queue_offset == QUEUE_TOKENS_FRAC);
  assign dec_sel[SEL_QUEUE_PAUSE] = dec_in_queue && (dec_queue_offset == QUEUE_PAUSE);

  // port, node and queue of the block
  wire [PORT_W-1:0] dec_port;
  wire [NODE_W-1:0] dec_node;
  wire [QUEUE_W-1:0] dec_queue;
  wire [MAP_PORTS-1:0] dec_port_hot;
  wire [NUM_NODES-1:0] dec_node_hot;
  wire [MAP_QUEUES-1:0] dec_queue_hot;

  assign dec_port = dec_in_port ? paddr[PORT_SHIFT+:PORT_W]
      : dec_in_node ? paddr[NODE_SHIFT+NODE_W+:PORT_W] : paddr[QUEUE_SHIFT+QUEUE_W+:PORT_W];
  assign dec_node = paddr[NODE_SHIFT+:NODE_W];
  assign dec_queue = paddr[QUEUE_SHIFT+:QUEUE_W];
  assign dec_port_hot = PORT_FIRST << dec_port;
  assign dec_node_hot = NODE_FIRST << dec_node;
  assign dec_queue_hot = QUEUE_FIRST << dec_queue;

  // read value of the addressed register
  wire [APB_DATA_W-1:0] dec_rdata;
  reg [ERR_W-1:0] err_status;
  reg [ERR_W-1:0] err_enable;

  bv_sched_csr_read #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PRIOS(NUM_PRIOS),
      .NUM_CELLS(NUM_CELLS)
  ) u_read (
      .sel_id               (dec_sel[SEL_ID]),
      .sel_build            (dec_sel[SEL_BUILD]),
      .sel_err_status       (dec_sel[SEL_ERR_STATUS]),
      .sel_err_enable       (dec_sel[SEL_ERR_ENABLE]),
      .sel_ctrl             (dec_sel[SEL_CTRL]),
      .sel_pause_incr       (dec_sel[SEL_PAUSE_INCR]),
      .sel_overhead         (dec_sel[SEL_OVERHEAD]),
      .sel_outstanding      (dec_sel[SEL_OUTSTANDING]),
      .sel_node_cfg         (dec_sel[SEL_NODE_CFG]),
      .sel_node_quantum     (dec_sel[SEL_NODE_QUANTUM]),
      .sel_node_deficit     (dec_sel[SEL_NODE_DEFICIT]),
      .sel_queue_cfg        (dec_sel[SEL_QUEUE_CFG]),
      .sel_queue_quantum    (dec_sel[SEL_QUEUE_QUANTUM]),
      .sel_queue_shape      (dec_sel[SEL_QUEUE_SHAPE]),
      .sel_queue_rate       (dec_sel[SEL_QUEUE_RATE]),
      .sel_queue_burst      (dec_sel[SEL_QUEUE_BURST]),
      .sel_queue_count      (dec_sel[SEL_QUEUE_COUNT]),
      .sel_queue_deficit    (dec_sel[SEL_QUEUE_DEFICIT]),
      .sel_queue_tokens     (dec_sel[SEL_QUEUE_TOKENS]),
      .sel_queue_tokens_frac(dec_sel[SEL_QUEUE_TOKENS_FRAC]),
      .sel_queue_pause      (dec_sel[SEL_QUEUE_PAUSE]),
      .port_hot             (dec_port_hot[NUM_PORTS-1:0]),
      .node_hot             (dec_node_hot),
      .queue_hot            (dec_queue_hot[NUM_PRIOS-1:0]),
      .err_status           (err_status),
      .err_enable           (err_enable),
      .cfg_port_enable      (cfg_port_enable),
      .cfg_pause_incr       (cfg_pause_incr),
      .cfg_overhead         (cfg_overhead),
      .cfg_node_strict      (cfg_node_strict),
      .cfg_node_quantum     (cfg_node_quantum),
      .cfg_queue_strict     (cfg_queue_strict),
      .cfg_queue_node       (cfg_queue_node),
      .cfg_queue_quantum    (cfg_queue_quantum),
      .cfg_shape_en         (cfg_shape_en),
      .cfg_rate             (cfg_rate),
      .cfg_burst            (cfg_burst),
      .backlog_count        (backlog_count),
      .arb_queue_deficit    (arb_queue_deficit),
      .arb_node_deficit     (arb_node_deficit),
      .shaper_tokens        (shaper_tokens),
      .pause_timer          (pause_timer),
      .arb_outstanding      (arb_outstanding),
      .rd_data              (dec_rdata)
  );

  // merged write value
  wire [APB_DATA_W-1:0] dec_lane_mask;
  wire [APB_DATA_W-1:0] dec_write_base;
  wire [APB_DATA_W-1:0] dec_wdata;

  genvar lane;
  generate
    for (lane = 0; lane < STRB_W; lane = lane + 1) begin : g_lane
      assign dec_lane_mask[BYTE_W*lane+:BYTE_W] = {BYTE_W{pstrb[lane]}};
    end
  endgenerate

  // ERR_STATUS merges with zero, because a write of its own value back would clear every set bit
  // in the lanes the strobes leave out
  assign dec_write_base = dec_sel[SEL_ERR_STATUS] ? {APB_DATA_W{1'b0}} : dec_rdata;
  assign dec_wdata = (pwdata & dec_lane_mask) | (dec_write_base & ~dec_lane_mask);

  // access checks
  wire dec_listed;
  wire dec_in_build;
  wire dec_locked;
  wire dec_quantum_bad;
  wire dec_err;

  assign dec_listed = |dec_sel;
  assign dec_in_build = dec_in_global
      || (|(dec_port_hot & PORT_PRESENT) && (!dec_in_queue || |(dec_queue_hot & QUEUE_PRESENT)));
  assign dec_locked = |(dec_sel & SEL_LOCKED) && |(dec_port_hot[NUM_PORTS-1:0] & cfg_port_enable);
  assign dec_quantum_bad = |(dec_sel & SEL_QUANTUM)
      && ((|dec_wdata[APB_DATA_W-1:QUANTUM_W]) || (dec_wdata[QUANTUM_W-1:0] < QUANTUM_MIN));
  assign dec_err = dec_misaligned || !dec_listed || !dec_in_build
      || (pwrite && (|(dec_sel & SEL_READ_ONLY) || dec_locked || dec_quantum_bad));

  // response
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready  <= 1'b0;
      pslverr <= 1'b0;
    end else if (access_first || pready) begin
      pready  <= access_first;
      pslverr <= access_first && dec_err;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prdata <= {APB_DATA_W{1'b0}};
    end else if (access_first) begin
      prdata <= (pwrite || dec_err) ? {APB_DATA_W{1'b0}} : dec_rdata;
    end
  end

  // write command
  reg [WRITE_SEL_W-1:0] wr_sel;
  reg [  NUM_PORTS-1:0] wr_port_hot;
  reg [  NUM_NODES-1:0] wr_node_hot;
  reg [  NUM_PRIOS-1:0] wr_queue_hot;
  reg [  WR_DATA_W-1:0] wr_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_sel <= {WRITE_SEL_W{1'b0}};
      wr_port_hot <= {NUM_PORTS{1'b0}};
      wr_node_hot <= {NUM_NODES{1'b0}};
      wr_queue_hot <= {NUM_PRIOS{1'b0}};
      wr_data <= {WR_DATA_W{1'b0}};
    end else if (access_first) begin
      wr_sel <= (pwrite && !dec_err) ? dec_sel[WRITE_SEL_W-1:0] : {WRITE_SEL_W{1'b0}};
      wr_port_hot <= dec_port_hot[NUM_PORTS-1:0];
      wr_node_hot <= dec_node_hot;
      wr_queue_hot <= dec_queue_hot[NUM_PRIOS-1:0];
      wr_data <= dec_wdata[WR_DATA_W-1:0];
    end
  end

  wire [WRITE_SEL_W-1:0] wr_load;

  assign wr_load = pready ? wr_sel : {WRITE_SEL_W{1'b0}};

  // error status and interrupt
  wire [ERR_W-1:0] err_event;
  wire [ERR_W-1:0] err_clear;

  assign err_event[ERR_ENQ_RANGE_BIT] = backlog_err_range;
  assign err_event[ERR_ENQ_OVERFLOW_BIT] = backlog_err_overflow;
  assign err_event[ERR_RPT_EMPTY_BIT] = |arb_err_rpt_empty;
  assign err_event[ERR_RPT_ZERO_BIT] = |arb_err_rpt_zero;
  assign err_clear = wr_load[SEL_ERR_STATUS] ? wr_data[ERR_W-1:0] : {ERR_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_status <= {ERR_W{1'b0}};
    end else if ((|err_event) || (|err_clear)) begin
      err_status <= (err_status & ~err_clear) | err_event;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_enable <= {ERR_W{1'b0}};
    end else if (wr_load[SEL_ERR_ENABLE]) begin
      err_enable <= wr_data[ERR_W-1:0];
    end
  end

  assign irq = |(err_status & err_enable);

  // port registers
  genvar port;
  genvar node;
  genvar queue;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
      // loads of this port, shared by its nodes and queues
      wire [WRITE_SEL_W-1:0] port_load;

      assign port_load = wr_load & {WRITE_SEL_W{wr_port_hot[port]}};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cfg_port_enable[port] <= 1'b0;
        end else if (port_load[SEL_CTRL]) begin
          cfg_port_enable[port] <= wr_data[PORT_CTRL_ENABLE_BIT];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cfg_pause_incr[port*INCR_W+:INCR_W] <= INCR_RESET;
        end else if (port_load[SEL_PAUSE_INCR]) begin
          cfg_pause_incr[port*INCR_W+:INCR_W] <= wr_data[INCR_W-1:0];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cfg_overhead[port*OVERHEAD_W+:OVERHEAD_W] <= OVERHEAD_RESET;
        end else if (port_load[SEL_OVERHEAD]) begin
          cfg_overhead[port*OVERHEAD_W+:OVERHEAD_W] <= wr_data[OVERHEAD_W-1:0];
        end
      end

      // node registers
      for (node = 0; node < NUM_NODES; node = node + 1) begin : g_node
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            cfg_node_strict[port*NUM_NODES+node] <= 1'b0;
          end else if (port_load[SEL_NODE_CFG] && wr_node_hot[node]) begin
            cfg_node_strict[port*NUM_NODES+node] <= wr_data[NODE_CFG_STRICT_BIT];
          end
        end

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            cfg_node_quantum[(port*NUM_NODES+node)*QUANTUM_W+:QUANTUM_W] <= QUANTUM_RESET;
          end else if (port_load[SEL_NODE_QUANTUM] && wr_node_hot[node]) begin
            cfg_node_quantum[(port*NUM_NODES+node)*QUANTUM_W+:QUANTUM_W] <= wr_data[QUANTUM_W-1:0];
          end
        end
      end

      // queue registers
      for (queue = 0; queue < NUM_PRIOS; queue = queue + 1) begin : g_queue
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            cfg_queue_strict[port*NUM_PRIOS+queue] <= 1'b0;
            cfg_queue_node[(port*NUM_PRIOS+queue)*NODE_W+:NODE_W] <= {NODE_W{1'b0}};
          end else if (port_load[SEL_QUEUE_CFG] && wr_queue_hot[queue]) begin
            cfg_queue_strict[port*NUM_PRIOS+queue] <= wr_data[QUEUE_CFG_STRICT_BIT];
            cfg_queue_node[(port*NUM_PRIOS+queue)*NODE_W+:NODE_W] <=
                wr_data[QUEUE_CFG_NODE_LSB+:NODE_W];
          end
        end

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            cfg_queue_quantum[(port*NUM_PRIOS+queue)*QUANTUM_W+:QUANTUM_W] <= QUANTUM_RESET;
          end else if (port_load[SEL_QUEUE_QUANTUM] && wr_queue_hot[queue]) begin
            cfg_queue_quantum[(port*NUM_PRIOS+queue)*QUANTUM_W+:QUANTUM_W] <=
                wr_data[QUANTUM_W-1:0];
          end
        end

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            cfg_shape_en[port*NUM_PRIOS+queue] <= 1'b0;
          end else if (port_load[SEL_QUEUE_SHAPE] && wr_queue_hot[queue]) begin
            cfg_shape_en[port*NUM_PRIOS+queue] <= wr_data[QUEUE_SHAPE_ENABLE_BIT];
          end
        end

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            cfg_rate[(port*NUM_PRIOS+queue)*RATE_W+:RATE_W] <= {RATE_W{1'b0}};
          end else if (port_load[SEL_QUEUE_RATE] && wr_queue_hot[queue]) begin
            cfg_rate[(port*NUM_PRIOS+queue)*RATE_W+:RATE_W] <= wr_data[RATE_W-1:0];
          end
        end

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            cfg_burst[(port*NUM_PRIOS+queue)*BURST_W+:BURST_W] <= {BURST_W{1'b0}};
          end else if (port_load[SEL_QUEUE_BURST] && wr_queue_hot[queue]) begin
            cfg_burst[(port*NUM_PRIOS+queue)*BURST_W+:BURST_W] <= wr_data[BURST_W-1:0];
          end
        end

        // pause clear
        assign csr_pause_clear[port*NUM_PRIOS+queue] = port_load[SEL_PAUSE_CLEAR] && wr_data[queue];
      end
    end
  endgenerate

endmodule
