module bv_sched_pause #(
    parameter NUM_PORTS = 4,
    parameter NUM_PRIOS = 8
) (
    clk,
    rst_n,
    rxpfc_valid,
    rxpfc_class_en,
    rxpfc_time,
    cfg_pause_incr,
    csr_pause_clear,
    pause_paused,
    pause_timer
);

  `include "bv_sched_defs.vh"

  // the widths include also needs NUM_CELLS, which this unit does not have
  localparam NUM_QUEUES = NUM_PORTS * NUM_PRIOS;
  localparam [31:0] ONE_WIDE = 1;
  localparam [PAUSE_W-1:0] TIMER_ONE = ONE_WIDE[PAUSE_W-1:0];

  input clk;
  input rst_n;
  input [NUM_PORTS-1:0] rxpfc_valid;
  input [NUM_PORTS*PFC_CLASSES-1:0] rxpfc_class_en;
  input [NUM_PORTS*PFC_CLASSES*PAUSE_W-1:0] rxpfc_time;
  input [NUM_PORTS*INCR_W-1:0] cfg_pause_incr;
  input [NUM_QUEUES-1:0] csr_pause_clear;
  output [NUM_QUEUES-1:0] pause_paused;
  output [NUM_QUEUES*PAUSE_W-1:0] pause_timer;

  // quantum accumulator and tick per port
  wire [NUM_PORTS-1:0] port_active;
  wire [NUM_PORTS-1:0] port_tick;
  wire [NUM_PORTS*INCR_W-1:0] accum_next;
  reg [NUM_PORTS*INCR_W-1:0] pause_accum;

  genvar port;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
      wire [INCR_W:0] accum_sum;

      assign port_active[port] = |pause_paused[port*NUM_PRIOS+:NUM_PRIOS];
      assign accum_sum = {1'b0, pause_accum[port*INCR_W+:INCR_W]} +
          {1'b0, cfg_pause_incr[port*INCR_W+:INCR_W]};
      assign accum_next[port*INCR_W+:INCR_W] = accum_sum[INCR_W-1:0];
      assign port_tick[port] = port_active[port] && accum_sum[INCR_W];
    end
  endgenerate

  integer index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pause_accum <= {(NUM_PORTS * INCR_W) {1'b0}};
    end else begin
      for (index = 0; index < NUM_PORTS; index = index + 1) begin
        if (port_active[index]) begin
          pause_accum[index*INCR_W+:INCR_W] <= accum_next[index*INCR_W+:INCR_W];
        end
      end
    end
  end

  // timers
  genvar i;
  generate
    for (i = 0; i < NUM_QUEUES; i = i + 1) begin : g_queue
      localparam PORT = i / NUM_PRIOS;
      localparam CLASS = PORT * PFC_CLASSES + i % NUM_PRIOS;

      wire load;
      wire clear;
      wire [PAUSE_W-1:0] frame_time;
      wire timer_one;
      wire timer_en;
      wire [PAUSE_W-1:0] timer_next;
      wire paused_next;
      reg [PAUSE_W-1:0] timer;
      reg paused;

      // frame, then clear, then tick
      assign load = rxpfc_valid[PORT] && rxpfc_class_en[CLASS];
      assign clear = csr_pause_clear[i];
      assign frame_time = rxpfc_time[CLASS*PAUSE_W+:PAUSE_W];
      assign timer_one = (timer == TIMER_ONE);
      assign timer_en = load || (paused && (clear || port_tick[PORT]));
      assign timer_next = load ? frame_time : (clear ? {PAUSE_W{1'b0}} : timer - 1'b1);
      assign paused_next = load ? (|frame_time) : (!clear && !timer_one);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          timer  <= PAUSE_MAX;
          paused <= 1'b1;
        end else if (timer_en) begin
          timer  <= timer_next;
          paused <= paused_next;
        end
      end

      assign pause_timer[i*PAUSE_W+:PAUSE_W] = timer;
      assign pause_paused[i] = paused;
    end
  endgenerate

  // classes at or above NUM_PRIOS are ignored
  genvar c;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_ignored
      for (c = NUM_PRIOS; c < PFC_CLASSES; c = c + 1) begin : g_class
        localparam CLASS = port * PFC_CLASSES + c;

        wire unused_frame = &{1'b0, rxpfc_class_en[CLASS], rxpfc_time[CLASS*PAUSE_W+:PAUSE_W]};
      end
    end
  endgenerate

endmodule
