module bv_sched_top (
    clk_core,
    rst_core_n,
    irq,
    enq0_valid,
    enq0_ready,
    enq0_port,
    enq0_queue,
    enq1_valid,
    enq1_ready,
    enq1_port,
    enq1_queue,
    grant_valid,
    grant_ready,
    grant_queue,
    rpt_valid,
    rpt_ready,
    rpt_len,
    rxpfc_valid,
    rxpfc_ready,
    rxpfc_class_en,
    rxpfc_time,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr
);

  parameter NUM_PORTS = 4;
  parameter NUM_PRIOS = 8;
  parameter NUM_CELLS = 16384;

  `include "bv_sched_defs.vh"
  `include "bv_sched_widths.vh"

  localparam BYTE_W = 8;
  localparam STRB_W = APB_DATA_W / BYTE_W;
  localparam PROT_W = 3;
  localparam NUM_NODE_REGS = NUM_PORTS * NUM_NODES;

  input clk_core;
  input rst_core_n;
  output irq;
  input enq0_valid;
  output enq0_ready;
  input [PORT_W-1:0] enq0_port;
  input [QUEUE_W-1:0] enq0_queue;
  input enq1_valid;
  output enq1_ready;
  input [PORT_W-1:0] enq1_port;
  input [QUEUE_W-1:0] enq1_queue;
  output [NUM_PORTS-1:0] grant_valid;
  input [NUM_PORTS-1:0] grant_ready;
  output [NUM_PORTS*QUEUE_W-1:0] grant_queue;
  input [NUM_PORTS-1:0] rpt_valid;
  output [NUM_PORTS-1:0] rpt_ready;
  input [NUM_PORTS*LEN_W-1:0] rpt_len;
  input [NUM_PORTS-1:0] rxpfc_valid;
  output [NUM_PORTS-1:0] rxpfc_ready;
  input [NUM_PORTS*PFC_CLASSES-1:0] rxpfc_class_en;
  input [NUM_PORTS*PFC_CLASSES*PAUSE_W-1:0] rxpfc_time;
  input psel;
  input penable;
  input pwrite;
  input [APB_ADDR_W-1:0] paddr;
  input [APB_DATA_W-1:0] pwdata;
  input [STRB_W-1:0] pstrb;
  input [PROT_W-1:0] pprot;
  output [APB_DATA_W-1:0] prdata;
  output pready;
  output pslverr;

  // reset
  wire rst_n;

  bv_rst_sync u_rst_sync (
      .clk        (clk_core),
      .rst_async_n(rst_core_n),
      .rst_sync_n (rst_n)
  );

  // one flop after the synchronizer makes the readies rise at the third edge
  reg top_ready;

  always @(posedge clk_core or negedge rst_n) begin
    if (!rst_n) begin
      top_ready <= 1'b0;
    end else if (!top_ready) begin
      top_ready <= 1'b1;
    end
  end

  assign enq0_ready  = top_ready;
  assign enq1_ready  = top_ready;
  assign rpt_ready   = {NUM_PORTS{top_ready}};
  assign rxpfc_ready = {NUM_PORTS{top_ready}};

  // qualified transfers
  wire [NUM_LANES-1:0] enq_valid;
  wire [NUM_LANES*PORT_W-1:0] enq_port;
  wire [NUM_LANES*QUEUE_W-1:0] enq_queue;
  wire [NUM_PORTS-1:0] rpt_take;
  wire [NUM_PORTS-1:0] rxpfc_take;

  assign enq_valid  = {enq1_valid, enq0_valid} & {NUM_LANES{top_ready}};
  assign enq_port   = {enq1_port, enq0_port};
  assign enq_queue  = {enq1_queue, enq0_queue};
  assign rpt_take   = rpt_valid & {NUM_PORTS{top_ready}};
  assign rxpfc_take = rxpfc_valid & {NUM_PORTS{top_ready}};

  // configuration
  wire [NUM_PORTS-1:0] cfg_port_enable;
  wire [NUM_PORTS*INCR_W-1:0] cfg_pause_incr;
  wire [NUM_PORTS*OVERHEAD_W-1:0] cfg_overhead;
  wire [NUM_NODE_REGS-1:0] cfg_node_strict;
  wire [NUM_NODE_REGS*QUANTUM_W-1:0] cfg_node_quantum;
  wire [NUM_QUEUES-1:0] cfg_queue_strict;
  wire [NUM_QUEUES*NODE_W-1:0] cfg_queue_node;
  wire [NUM_QUEUES*QUANTUM_W-1:0] cfg_queue_quantum;
  wire [NUM_QUEUES-1:0] cfg_shape_en;
  wire [NUM_QUEUES*RATE_W-1:0] cfg_rate;
  wire [NUM_QUEUES*BURST_W-1:0] cfg_burst;
  wire [NUM_QUEUES-1:0] csr_pause_clear;

  // unit state
  wire [NUM_QUEUES-1:0] backlog_nonempty;
  wire [NUM_QUEUES*CNT_W-1:0] backlog_count;
  wire backlog_err_range;
  wire backlog_err_overflow;
  wire [NUM_QUEUES-1:0] shaper_conform;
  wire [NUM_QUEUES*TOKEN_W-1:0] shaper_tokens;
  wire [NUM_QUEUES-1:0] pause_paused;
  wire [NUM_QUEUES*PAUSE_W-1:0] pause_timer;

  // per-port arbiter results
  wire [NUM_PORTS-1:0] arb_pick_valid;
  wire [NUM_PORTS*QUEUE_W-1:0] arb_pick_queue;
  wire [NUM_PORTS-1:0] arb_charge_valid;
  wire [NUM_PORTS*QUEUE_W-1:0] arb_charge_queue;
  wire [NUM_PORTS*LEN_W-1:0] arb_charge_len;
  wire [NUM_QUEUES*DEFICIT_W-1:0] arb_queue_deficit;
  wire [NUM_NODE_REGS*DEFICIT_W-1:0] arb_node_deficit;
  wire [NUM_PORTS*OUT_CNT_W-1:0] arb_outstanding;
  wire [NUM_PORTS-1:0] arb_err_rpt_empty;
  wire [NUM_PORTS-1:0] arb_err_rpt_zero;

  // register block
  bv_sched_csr #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PRIOS(NUM_PRIOS),
      .NUM_CELLS(NUM_CELLS)
  ) u_csr (
      .clk                 (clk_core),
      .rst_n               (rst_n),
      .psel                (psel),
      .penable             (penable),
      .pwrite              (pwrite),
      .paddr               (paddr),
      .pwdata              (pwdata),
      .pstrb               (pstrb),
      .prdata              (prdata),
      .pready              (pready),
      .pslverr             (pslverr),
      .irq                 (irq),
      .cfg_port_enable     (cfg_port_enable),
      .cfg_pause_incr      (cfg_pause_incr),
      .cfg_overhead        (cfg_overhead),
      .cfg_node_strict     (cfg_node_strict),
      .cfg_node_quantum    (cfg_node_quantum),
      .cfg_queue_strict    (cfg_queue_strict),
      .cfg_queue_node      (cfg_queue_node),
      .cfg_queue_quantum   (cfg_queue_quantum),
      .cfg_shape_en        (cfg_shape_en),
      .cfg_rate            (cfg_rate),
      .cfg_burst           (cfg_burst),
      .csr_pause_clear     (csr_pause_clear),
      .backlog_count       (backlog_count),
      .arb_queue_deficit   (arb_queue_deficit),
      .arb_node_deficit    (arb_node_deficit),
      .shaper_tokens       (shaper_tokens),
      .pause_timer         (pause_timer),
      .arb_outstanding     (arb_outstanding),
      .backlog_err_range   (backlog_err_range),
      .backlog_err_overflow(backlog_err_overflow),
      .arb_err_rpt_empty   (arb_err_rpt_empty),
      .arb_err_rpt_zero    (arb_err_rpt_zero)
  );

  // packet counts
  bv_sched_backlog #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PRIOS(NUM_PRIOS),
      .NUM_CELLS(NUM_CELLS)
  ) u_backlog (
      .clk                 (clk_core),
      .rst_n               (rst_n),
      .enq_valid           (enq_valid),
      .enq_port            (enq_port),
      .enq_queue           (enq_queue),
      .arb_pick_valid      (arb_pick_valid),
      .arb_pick_queue      (arb_pick_queue),
      .backlog_nonempty    (backlog_nonempty),
      .backlog_count       (backlog_count),
      .backlog_err_range   (backlog_err_range),
      .backlog_err_overflow(backlog_err_overflow)
  );

  // token buckets
  bv_sched_shaper #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PRIOS(NUM_PRIOS)
  ) u_shaper (
      .clk             (clk_core),
      .rst_n           (rst_n),
      .cfg_shape_en    (cfg_shape_en),
      .cfg_rate        (cfg_rate),
      .cfg_burst       (cfg_burst),
      .cfg_overhead    (cfg_overhead),
      .arb_charge_valid(arb_charge_valid),
      .arb_charge_queue(arb_charge_queue),
      .arb_charge_len  (arb_charge_len),
      .shaper_conform  (shaper_conform),
      .shaper_tokens   (shaper_tokens)
  );

  // pause timers
  bv_sched_pause #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PRIOS(NUM_PRIOS)
  ) u_pause (
      .clk            (clk_core),
      .rst_n          (rst_n),
      .rxpfc_valid    (rxpfc_take),
      .rxpfc_class_en (rxpfc_class_en),
      .rxpfc_time     (rxpfc_time),
      .cfg_pause_incr (cfg_pause_incr),
      .csr_pause_clear(csr_pause_clear),
      .pause_paused   (pause_paused),
      .pause_timer    (pause_timer)
  );

  // one arbiter per port
  genvar port;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
      bv_sched_arb #(
          .NUM_PRIOS(NUM_PRIOS)
      ) u_arb (
          .clk              (clk_core),
          .rst_n            (rst_n),
          .cfg_enable       (cfg_port_enable[port]),
          .cfg_node_strict  (cfg_node_strict[port*NUM_NODES+:NUM_NODES]),
          .cfg_node_quantum (cfg_node_quantum[port*NUM_NODES*QUANTUM_W+:NUM_NODES*QUANTUM_W]),
          .cfg_queue_strict (cfg_queue_strict[port*NUM_PRIOS+:NUM_PRIOS]),
          .cfg_queue_node   (cfg_queue_node[port*NUM_PRIOS*NODE_W+:NUM_PRIOS*NODE_W]),
          .cfg_queue_quantum(cfg_queue_quantum[port*NUM_PRIOS*QUANTUM_W+:NUM_PRIOS*QUANTUM_W]),
          .backlog_nonempty (backlog_nonempty[port*NUM_PRIOS+:NUM_PRIOS]),
          .pause_paused     (pause_paused[port*NUM_PRIOS+:NUM_PRIOS]),
          .shaper_conform   (shaper_conform[port*NUM_PRIOS+:NUM_PRIOS]),
          .arb_grant_valid  (grant_valid[port]),
          .grant_ready      (grant_ready[port]),
          .arb_grant_queue  (grant_queue[port*QUEUE_W+:QUEUE_W]),
          .rpt_valid        (rpt_take[port]),
          .rpt_len          (rpt_len[port*LEN_W+:LEN_W]),
          .arb_pick_valid   (arb_pick_valid[port]),
          .arb_pick_queue   (arb_pick_queue[port*QUEUE_W+:QUEUE_W]),
          .arb_charge_valid (arb_charge_valid[port]),
          .arb_charge_queue (arb_charge_queue[port*QUEUE_W+:QUEUE_W]),
          .arb_charge_len   (arb_charge_len[port*LEN_W+:LEN_W]),
          .arb_queue_deficit(arb_queue_deficit[port*NUM_PRIOS*DEFICIT_W+:NUM_PRIOS*DEFICIT_W]),
          .arb_node_deficit (arb_node_deficit[port*NUM_NODES*DEFICIT_W+:NUM_NODES*DEFICIT_W]),
          .arb_outstanding  (arb_outstanding[port*OUT_CNT_W+:OUT_CNT_W]),
          .arb_err_rpt_empty(arb_err_rpt_empty[port]),
          .arb_err_rpt_zero (arb_err_rpt_zero[port])
      );
    end
  endgenerate

endmodule
