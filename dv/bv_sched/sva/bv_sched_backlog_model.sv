module bv_sched_backlog_model (
    clk,
    rst_n,
    enq_valid,
    enq_port,
    enq_queue,
    arb_pick_valid,
    arb_pick_queue,
    lane_in_range,
    queue_refused,
    queue_expected
);

  parameter NUM_PORTS = 4;
  parameter NUM_PRIOS = 8;
  parameter NUM_CELLS = 16384;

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

  input clk;
  input rst_n;
  input [NUM_LANES-1:0] enq_valid;
  input [NUM_LANES*PORT_W-1:0] enq_port;
  input [NUM_LANES*QUEUE_W-1:0] enq_queue;
  input [NUM_PORTS-1:0] arb_pick_valid;
  input [NUM_PORTS*QUEUE_W-1:0] arb_pick_queue;
  output [NUM_LANES-1:0] lane_in_range;
  output [NUM_QUEUES-1:0] queue_refused;
  output [NUM_QUEUES*WIDE_W-1:0] queue_expected;

  // notices in range, lane by lane
  genvar lane;
  generate
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_lane
      assign lane_in_range[lane] =
          ({{(32 - PORT_W) {1'b0}}, enq_port[lane*PORT_W+:PORT_W]} < PORTS_WORD) &&
          ({{(32 - QUEUE_W) {1'b0}}, enq_queue[lane*QUEUE_W+:QUEUE_W]} < PRIOS_WORD);
    end
  endgenerate

  // accepted notices less picks, kept apart from the design
  genvar queue;
  generate
    for (queue = 0; queue < NUM_QUEUES; queue = queue + 1) begin : g_queue
      localparam [31:0] PORT_WORD = queue / NUM_PRIOS;
      localparam [31:0] PRIO_WORD = queue % NUM_PRIOS;
      localparam [PORT_W-1:0] PORT_ID = PORT_WORD[PORT_W-1:0];
      localparam [QUEUE_W-1:0] PRIO_ID = PRIO_WORD[QUEUE_W-1:0];
      localparam PORT = queue / NUM_PRIOS;

      reg [WIDE_W-1:0] expected;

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
      assign queue_expected[queue*WIDE_W+:WIDE_W] = expected;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          expected <= {WIDE_W{1'b0}};
        end else begin
          expected <= after_lane1 - {{(WIDE_W - 1) {1'b0}}, picked};
        end
      end
    end
  endgenerate

endmodule
