module bv_sched_backlog_checker (
    clk,
    rst_n,
    enq_valid,
    enq_port,
    enq_queue,
    arb_pick_valid,
    arb_pick_queue,
    backlog_nonempty,
    backlog_count,
    backlog_err_range,
    backlog_err_overflow
);

  parameter NUM_PORTS = 4;
  parameter NUM_PRIOS = 8;
  parameter NUM_CELLS = 16384;

  `include "bv_sched_defs.vh"
  `include "bv_sched_widths.vh"

  // two bits of headroom above the count, so a wrong sum cannot wrap into range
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
  input [NUM_QUEUES-1:0] backlog_nonempty;
  input [NUM_QUEUES*CNT_W-1:0] backlog_count;
  input backlog_err_range;
  input backlog_err_overflow;

  // nothing is checked before the first reset, because flops start random in simulation
  reg  reset_seen;
  wire checking;

  initial reset_seen = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  assign checking = rst_n && reset_seen;

  // specification model of the counts, shared with the formal harness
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

  // range errors
  wire [NUM_LANES-1:0] lane_range;

  genvar lane;
  generate
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_lane
      assign lane_range[lane] = enq_valid[lane] &&
          (({{(32 - PORT_W) {1'b0}}, enq_port[lane*PORT_W+:PORT_W]} >= PORTS_WORD) ||
           ({{(32 - QUEUE_W) {1'b0}}, enq_queue[lane*QUEUE_W+:QUEUE_W]} >= PRIOS_WORD));
    end
  endgenerate

  a_err_range :
  assert property (@(posedge clk) disable iff (!checking) backlog_err_range == |lane_range)
  else $error("bv_sched_backlog: range error %0b, lanes %b", backlog_err_range, lane_range);

  // picks name a queue with packets, which the formal proof of the backlog assumes
  genvar port;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
      wire [QUEUE_W-1:0] pick_queue = arb_pick_queue[port*QUEUE_W+:QUEUE_W];

      a_pick_nonempty :
      assert property (@(posedge clk) disable iff (!checking)
          arb_pick_valid[port] |-> ({{(32 - QUEUE_W) {1'b0}}, pick_queue} < PRIOS_WORD) &&
          backlog_nonempty[port*NUM_PRIOS+integer'(pick_queue)])
      else $error("bv_sched_backlog: port %0d picked queue %0d without packets", port, pick_queue);
    end
  endgenerate

  // counts, each against the value expected from the one before
  wire [NUM_QUEUES-1:0] queue_overflow;

  genvar queue;
  generate
    for (queue = 0; queue < NUM_QUEUES; queue = queue + 1) begin : g_queue
      localparam PORT = queue / NUM_PRIOS;
      localparam [31:0] PORT_WORD = PORT;
      localparam [31:0] PRIO_WORD = queue % NUM_PRIOS;
      localparam [PORT_W-1:0] PORT_ID = PORT_WORD[PORT_W-1:0];
      localparam [QUEUE_W-1:0] PRIO_ID = PRIO_WORD[QUEUE_W-1:0];

      wire [CNT_W-1:0] count;
      wire hit0;
      wire hit1;
      wire pick;
      wire take0;
      wire take1;
      wire [WIDE_W-1:0] after_lane0;
      wire [WIDE_W-1:0] after_pick;
      reg [CNT_W-1:0] count_expected;

      assign count = backlog_count[queue*CNT_W+:CNT_W];
      assign hit0 = enq_valid[0] && (enq_port[0+:PORT_W] == PORT_ID) &&
          (enq_queue[0+:QUEUE_W] == PRIO_ID);
      assign hit1 = enq_valid[1] && (enq_port[PORT_W+:PORT_W] == PORT_ID) &&
          (enq_queue[QUEUE_W+:QUEUE_W] == PRIO_ID);
      assign pick = arb_pick_valid[PORT] && (arb_pick_queue[PORT*QUEUE_W+:QUEUE_W] == PRIO_ID);

      assign take0 = hit0 && ({2'b00, count} < CELLS_WIDE);
      assign after_lane0 = {2'b00, count} + take0;
      assign take1 = hit1 && (after_lane0 < CELLS_WIDE);
      assign after_pick = after_lane0 + take1 - pick;
      assign queue_overflow[queue] = (hit0 && !take0) || (hit1 && !take1);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_expected <= {CNT_W{1'b0}};
        end else begin
          count_expected <= after_pick[CNT_W-1:0];
        end
      end

      a_pick_nonempty :
      assert property (@(posedge clk) disable iff (!checking) pick |-> count != 0)
      else $error("bv_sched_backlog: queue %0d picked with a count of zero", queue);

      a_count_step :
      assert property (@(posedge clk) disable iff (!checking) count == count_expected)
      else
        $error("bv_sched_backlog: queue %0d count %0d, expected %0d", queue, count, count_expected);

      if (NUM_CELLS < (1 << CNT_W) - 1) begin : g_cells_range
        a_count_max :
        assert property (@(posedge clk) disable iff (!checking) {2'b00, count} <= CELLS_WIDE)
        else $error("bv_sched_backlog: queue %0d count %0d above NUM_CELLS", queue, count);
      end

      a_nonempty :
      assert property (@(posedge clk) disable iff (!checking)
          backlog_nonempty[queue] == (count != 0))
      else $error("bv_sched_backlog: queue %0d nonempty does not follow the count", queue);

      // accepted notices less picks
      wire [WIDE_W-1:0] expected = queue_expected[queue*WIDE_W+:WIDE_W];

      a_count_above_zero :
      assert property (@(posedge clk) disable iff (!checking) !expected[WIDE_W-1])
      else $error("bv_sched_backlog: queue %0d picked more often than it was filled", queue);

      a_count_within_cells :
      assert property (@(posedge clk) disable iff (!checking) expected <= CELLS_WIDE)
      else $error("bv_sched_backlog: queue %0d accepted past NUM_CELLS", queue);

      a_count_accepted :
      assert property (@(posedge clk) disable iff (!checking) {2'b00, count} == expected)
      else
        $error(
            "bv_sched_backlog: queue %0d count %0d, accepted less picked %0d",
            queue,
            count,
            expected
        );

      a_count_nonempty :
      assert property (@(posedge clk) disable iff (!checking)
          backlog_nonempty[queue] == (count != {CNT_W{1'b0}}))
      else $error("bv_sched_backlog: queue %0d nonempty flag off its count %0d", queue, count);
    end
  endgenerate

  a_err_overflow :
  assert property (@(posedge clk) disable iff (!checking) backlog_err_overflow == |queue_overflow)
  else
    $error(
        "bv_sched_backlog: overflow error %0b, expected %0b", backlog_err_overflow, |queue_overflow
    );

  // error outputs against the accepted notices
  a_range_error :
  assert property (@(posedge clk) disable iff (!checking)
      backlog_err_range == |(enq_valid & ~lane_in_range))
  else $error("bv_sched_backlog: range error %0b off the notices", backlog_err_range);

  a_overflow_error :
  assert property (@(posedge clk) disable iff (!checking) backlog_err_overflow == |queue_refused)
  else $error("bv_sched_backlog: overflow error %0b off the refused notices", backlog_err_overflow);

endmodule

bind bv_sched_backlog bv_sched_backlog_checker #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_PRIOS(NUM_PRIOS),
    .NUM_CELLS(NUM_CELLS)
) u_bv_sched_backlog_checker (
    .clk(clk),
    .rst_n(rst_n),
    .enq_valid(enq_valid),
    .enq_port(enq_port),
    .enq_queue(enq_queue),
    .arb_pick_valid(arb_pick_valid),
    .arb_pick_queue(arb_pick_queue),
    .backlog_nonempty(backlog_nonempty),
    .backlog_count(backlog_count),
    .backlog_err_range(backlog_err_range),
    .backlog_err_overflow(backlog_err_overflow)
);
