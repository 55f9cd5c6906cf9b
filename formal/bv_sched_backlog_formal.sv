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
  localparam [31:0] PORTS_WORD = NUM_PORTS;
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

  // notices in range, lane by lane
  wire [NUM_LANES-1:0] lane_in_range;

  genvar lane;
  generate
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_lane
      assign lane_in_range[lane] =
          ({{(32 - PORT_W) {1'b0}}, enq_port[lane*PORT_W+:PORT_W]} < PORTS_WORD) &&
          ({{(32 - QUEUE_W) {1'b0}}, enq_queue[lane*QUEUE_W+:QUEUE_W]} < PRIOS_WORD);
    end
  endgenerate

  // accepted notices less picks, kept apart from the design
  wire [NUM_QUEUES-1:0] queue_refused;

  genvar queue;
  generate
    for (queue = 0; queue < NUM_QUEUES; queue = queue + 1) begin : g_queue
      localparam [31:0] PORT_WORD = queue / NUM_PRIOS;
      localparam [31:0] PRIO_WORD = queue % NUM_PRIOS;
      localparam [PORT_W-1:0] PORT_ID = PORT_WORD[PORT_W-1:0];
      localparam [QUEUE_W-1:0] PRIO_ID = PRIO_WORD[QUEUE_W-1:0];
      localparam PORT = queue / NUM_PRIOS;

      reg [WIDE_W-1:0] expected;
      wire [CNT_W-1:0] count = backlog_count[queue*CNT_W+:CNT_W];

      wire notice0 = enq_valid[0] && lane_in_range[0] && (enq_port[0+:PORT_W] == PORT_ID) &&
          (enq_queue[0+:QUEUE_W] == PRIO_ID);
      wire notice1 = enq_valid[1] && lane_in_range[1] &&
          (enq_port[PORT_W+:PORT_W] == PORT_ID) && (enq_queue[QUEUE_W+:QUEUE_W] == PRIO_ID);
      wire picked = arb_pick_valid[PORT] && (arb_pick_queue[PORT*QUEUE_W+:QUEUE_W] == PRIO_ID);

      // lane 0 first, each lane against NUM_CELLS, then the pick
      wire accept0 = notice0 && (expected < CELLS_WIDE);
      wire [WIDE_W-1:0] after_lane0 = expected + {{(WIDE_W - 1) {1'b0}}, accept0};
      wire accept1 = notice1 && (after_lane0 < CELLS_WIDE);
      wire [WIDE_W-1:0] after_lane1 = after_lane0 + {{(WIDE_W - 1) {1'b0}}, accept1};

      assign queue_refused[queue] = (notice0 && !accept0) || (notice1 && !accept1);

      always @(posedge clk) begin
        if (!rst_n) begin
          expected <= {WIDE_W{1'b0}};
        end else begin
          expected <= after_lane1 - {{(WIDE_W - 1) {1'b0}}, picked};
        end
      end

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
