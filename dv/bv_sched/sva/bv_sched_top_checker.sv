module bv_sched_top_checker (
    clk,
    rst_core_n,
    rst_n,
    enq0_ready,
    enq1_ready,
    rpt_ready,
    rxpfc_ready,
    grant_valid,
    grant_ready,
    grant_queue,
    pready
);

  parameter NUM_PORTS = 4;
  parameter NUM_PRIOS = 8;
  parameter NUM_CELLS = 16384;

  // shared include, most of its constants belong to other units
  /* verilator lint_off UNUSEDPARAM */
  `include "bv_sched_defs.vh"
  `include "bv_sched_widths.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam READY_W = 2 + 2 * NUM_PORTS;

  input clk;
  input rst_core_n;
  input rst_n;
  input enq0_ready;
  input enq1_ready;
  input [NUM_PORTS-1:0] rpt_ready;
  input [NUM_PORTS-1:0] rxpfc_ready;
  input [NUM_PORTS-1:0] grant_valid;
  input [NUM_PORTS-1:0] grant_ready;
  input [NUM_PORTS*QUEUE_W-1:0] grant_queue;
  input pready;

  // nothing is checked before the first reset, because flops start random in simulation
  reg reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  wire checking;

  assign checking = rst_n && reset_seen;

  wire [READY_W-1:0] readies;

  assign readies = {rxpfc_ready, rpt_ready, enq1_ready, enq0_ready};

  // reset holds every ready, pready and grant low
  a_quiet_in_reset :
  assert property (@(posedge clk) disable iff (!reset_seen)
      !rst_n |-> (readies == {READY_W{1'b0}}) && !pready && (grant_valid == {NUM_PORTS{1'b0}}))
  else $error("bv_sched_top: ready, pready or grant_valid high in reset");

  // edges seen since rst_core_n rose, counted from the port rather than the synchronizer
  reg [1:0] edges_since_release;
  reg core_reset_seen;

  initial core_reset_seen = 1'b0;

  always @(posedge clk or negedge rst_core_n) begin
    if (!rst_core_n) begin
      edges_since_release <= 2'd0;
      core_reset_seen <= 1'b1;
    end else if (edges_since_release != 2'd3) begin
      edges_since_release <= edges_since_release + 2'd1;
    end
  end

  a_ready_third_edge :
  assert property (@(posedge clk) disable iff (!core_reset_seen || !rst_core_n)
      (edges_since_release == 2'd3) ? (readies == {READY_W{1'b1}}) : (readies == {READY_W{1'b0}}))
  else
    $error(
        "bv_sched_top: input readies %b, %0d edges after rst_core_n rose",
        readies,
        edges_since_release
    );

  // grant payload of the previous cycle, kept in plain registers rather than $past
  reg [NUM_PORTS-1:0] grant_stalled;
  reg [NUM_PORTS*QUEUE_W-1:0] grant_queue_prev;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_stalled <= {NUM_PORTS{1'b0}};
      grant_queue_prev <= {NUM_PORTS * QUEUE_W{1'b0}};
    end else begin
      grant_stalled <= grant_valid & ~grant_ready;
      grant_queue_prev <= grant_queue;
    end
  end

  genvar port;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
      a_grant_holds :
      assert property (@(posedge clk) disable iff (!checking)
          grant_stalled[port] |-> grant_valid[port]
          && (grant_queue[port*QUEUE_W+:QUEUE_W] == grant_queue_prev[port*QUEUE_W+:QUEUE_W]))
      else $error("bv_sched_top: grant of port %0d changed before it was taken", port);
    end
  endgenerate

endmodule

bind bv_sched_top bv_sched_top_checker #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_PRIOS(NUM_PRIOS),
    .NUM_CELLS(NUM_CELLS)
) u_bv_sched_top_checker (
    .clk        (clk_core),
    .rst_core_n (rst_core_n),
    .rst_n      (rst_n),
    .enq0_ready (enq0_ready),
    .enq1_ready (enq1_ready),
    .rpt_ready  (rpt_ready),
    .rxpfc_ready(rxpfc_ready),
    .grant_valid(grant_valid),
    .grant_ready(grant_ready),
    .grant_queue(grant_queue),
    .pready     (pready)
);
