module bv_sched_backlog_formal (
    clk,
    rst_n,
    enq_valid,
    enq_port,
    enq_queue,
    arb_pick_valid,
    arb_pick_queue
);

  parameter NUM_CELLS = 15;
  localparam NUM_PORTS = 2;
  localparam NUM_PRIOS = 4;

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_sched_defs.vh"
  `include "bv_sched_widths.vh"
  /* verilator lint_on UNUSEDPARAM */

  // two bits above the count, so a step past either end stays visible
  localparam WIDE_W = CNT_W + 2;
  localparam [31:0] CELLS_WORD = NUM_CELLS;
  localparam [31:0] PRIOS_WORD = NUM_PRIOS;
  localparam [WIDE_W-1:0] CELLS_WIDE = CELLS_WORD[WIDE_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire [NUM_LANES-1:0] enq_valid;
  input wire [NUM_LANES*PORT_W-1:0] enq_port;
  input wire [NUM_LANES*QUEUE_W-1:0] enq_queue;
  input wire [NUM_PORTS-1:0] arb_pick_valid;
  input wire [NUM_PORTS*QUEUE_W-1:0] arb_pick_queue;

  wire [NUM_QUEUES-1:0] backlog_nonempty;
  wire [NUM_QUEUES*CNT_W-1:0] backlog_count;
  wire backlog_err_range;
  wire backlog_err_overflow;

  bv_sched_backlog #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PRIOS(NUM_PRIOS),
      .NUM_CELLS(NUM_CELLS)
  ) u_backlog (
      .clk                 (clk),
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

  // reset in the first cycle only
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end

  // a pick names a queue of its port whose count is above zero, as the arbiter's proof shows
  genvar port;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
      wire [QUEUE_W-1:0] pick_queue = arb_pick_queue[port*QUEUE_W+:QUEUE_W];

      always @(*) begin
        if (arb_pick_valid[port]) begin
          assume ({{(32 - QUEUE_W) {1'b0}}, pick_queue} < PRIOS_WORD);
          assume (backlog_nonempty[port*NUM_PRIOS+pick_queue]);
        end
      end
    end
  endgenerate

  // specification model of the counts, shared with the bound checker
  wire [NUM_LANES-1:0] lane_in_range;
  wire [NUM_QUEUES-1:0] queue_refused;
  wire [NUM_QUEUES*WIDE_W-1:0] queue_expected;

  bv_sched_backlog_model #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PRIOS(NUM_PRIOS),
      .NUM_CELLS(NUM_CELLS)
  ) u_model (
      .clk           (clk),
      .rst_n         (rst_n),
      .enq_valid     (enq_valid),
      .enq_port      (enq_port),
      .enq_queue     (enq_queue),
      .arb_pick_valid(arb_pick_valid),
      .arb_pick_queue(arb_pick_queue),
      .lane_in_range (lane_in_range),
      .queue_refused (queue_refused),
      .queue_expected(queue_expected)
  );

  genvar queue;
  generate
    for (queue = 0; queue < NUM_QUEUES; queue = queue + 1) begin : g_queue
      wire [WIDE_W-1:0] expected = queue_expected[queue*WIDE_W+:WIDE_W];
      wire [CNT_W-1:0] count = backlog_count[queue*CNT_W+:CNT_W];

      always @(*) begin
        if (started && rst_n) begin
          // never below zero nor above NUM_CELLS
          assert (!expected[WIDE_W-1]);
          assert (expected <= CELLS_WIDE);

          // the count is the accepted notices less the picks
          assert ({2'b00, count} == expected);
          assert (backlog_nonempty[queue] == (count != {CNT_W{1'b0}}));
        end
      end
    end
  endgenerate

  // error outputs of the offending cycle
  always @(*) begin
    if (started && rst_n) begin
      assert (backlog_err_range == |(enq_valid & ~lane_in_range));
      assert (backlog_err_overflow == |queue_refused);
    end
  end

endmodule
