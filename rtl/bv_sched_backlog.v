module bv_sched_backlog #(
    parameter NUM_PORTS = 4,
    parameter NUM_PRIOS = 8,
    parameter NUM_CELLS = 16384
) (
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

  `include "bv_sched_defs.vh"
  `include "bv_sched_widths.vh"

  localparam [31:0] CELLS_WIDE = NUM_CELLS;
  localparam [31:0] ALMOST_WIDE = NUM_CELLS - 1;
  localparam [31:0] ONE_WIDE = 1;
  localparam [31:0] TWO_WIDE = 2;
  localparam [CNT_W-1:0] CNT_FULL = CELLS_WIDE[CNT_W-1:0];
  localparam [CNT_W-1:0] CNT_ALMOST = ALMOST_WIDE[CNT_W-1:0];
  localparam [CNT_W-1:0] CNT_ONE = ONE_WIDE[CNT_W-1:0];
  localparam [CNT_W-1:0] STEP_UP_TWO = TWO_WIDE[CNT_W-1:0];
  localparam [CNT_W-1:0] STEP_DOWN = {CNT_W{1'b1}};

  input clk;
  input rst_n;
  input [NUM_LANES-1:0] enq_valid;
  input [NUM_LANES*PORT_W-1:0] enq_port;
  input [NUM_LANES*QUEUE_W-1:0] enq_queue;
  input [NUM_PORTS-1:0] arb_pick_valid;
  input [NUM_PORTS*QUEUE_W-1:0] arb_pick_queue;
  output [NUM_QUEUES-1:0] backlog_nonempty;
  output [NUM_QUEUES*CNT_W-1:0] backlog_count;
  output backlog_err_range;
  output backlog_err_overflow;

  // range check per lane
  wire [NUM_LANES-1:0] lane_out_of_range;

  genvar lane;
  generate
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_lane
      wire port_out;
      wire queue_out;

      if (NUM_PORTS < (1 << PORT_W)) begin : g_port_check
        localparam [31:0] PORT_LIMIT_WIDE = NUM_PORTS;
        localparam [PORT_W-1:0] PORT_LIMIT = PORT_LIMIT_WIDE[PORT_W-1:0];
        assign port_out = (enq_port[lane*PORT_W+:PORT_W] >= PORT_LIMIT);
      end else begin : g_port_full
        assign port_out = 1'b0;
      end

      if (NUM_PRIOS < (1 << QUEUE_W)) begin : g_queue_check
        localparam [31:0] QUEUE_LIMIT_WIDE = NUM_PRIOS;
        localparam [QUEUE_W-1:0] QUEUE_LIMIT = QUEUE_LIMIT_WIDE[QUEUE_W-1:0];
        assign queue_out = (enq_queue[lane*QUEUE_W+:QUEUE_W] >= QUEUE_LIMIT);
      end else begin : g_queue_full
        assign queue_out = 1'b0;
      end

      assign lane_out_of_range[lane] = enq_valid[lane] && (port_out || queue_out);
    end
  endgenerate

  assign backlog_err_range = |lane_out_of_range;

  // counts
  wire [NUM_QUEUES-1:0] queue_rejected;

  genvar queue;
  generate
    for (queue = 0; queue < NUM_QUEUES; queue = queue + 1) begin : g_queue
      localparam [31:0] PORT = queue / NUM_PRIOS;
      localparam [31:0] PRIO = queue % NUM_PRIOS;
      localparam [PORT_W-1:0] PORT_ID = PORT[PORT_W-1:0];
      localparam [QUEUE_W-1:0] PRIO_ID = PRIO[QUEUE_W-1:0];

      wire hit0;
      wire hit1;
      wire pick;
      wire full;
      wire almost_full;
      wire count_one;
      wire take0;
      wire take1;
      wire accept_two;
      wire accept_one;
      wire drop_one;
      wire count_en;
      wire nonempty_next;
      wire [CNT_W-1:0] count_step;
      wire [CNT_W-1:0] count_next;
      reg [CNT_W-1:0] count;
      reg nonempty;

      // lane and pick decode
      assign hit0 = enq_valid[0] && (enq_port[0+:PORT_W] == PORT_ID) &&
          (enq_queue[0+:QUEUE_W] == PRIO_ID);
      assign hit1 = enq_valid[1] && (enq_port[PORT_W+:PORT_W] == PORT_ID) &&
          (enq_queue[QUEUE_W+:QUEUE_W] == PRIO_ID);
      assign pick = arb_pick_valid[PORT] && (arb_pick_queue[PORT*QUEUE_W+:QUEUE_W] == PRIO_ID);

      // lane 1 sees the count after lane 0
      assign full = (count == CNT_FULL);
      assign almost_full = (count == CNT_ALMOST);
      assign count_one = (count == CNT_ONE);
      assign take0 = hit0 && !full;
      assign take1 = hit1 && !full && !(take0 && almost_full);
      assign queue_rejected[queue] = (hit0 && !take0) || (hit1 && !take1);

      // count step
      assign accept_two = take0 && take1;
      assign accept_one = take0 ^ take1;
      assign drop_one = pick && !accept_two && !accept_one;
      assign count_en = accept_two || (accept_one ^ pick);
      assign count_step = drop_one ? STEP_DOWN : ((accept_two && !pick) ? STEP_UP_TWO : CNT_ONE);
      assign count_next = count + count_step;
      assign nonempty_next = !(drop_one && count_one);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count <= {CNT_W{1'b0}};
          nonempty <= 1'b0;
        end else if (count_en) begin
          count <= count_next;
          nonempty <= nonempty_next;
        end
      end

      assign backlog_count[queue*CNT_W+:CNT_W] = count;
      assign backlog_nonempty[queue] = nonempty;
    end
  endgenerate

  assign backlog_err_overflow = |queue_rejected;

endmodule
