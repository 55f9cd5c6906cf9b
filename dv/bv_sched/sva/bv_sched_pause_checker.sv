module bv_sched_pause_checker (
    clk,
    rst_n,
    rxpfc_valid,
    rxpfc_class_en,
    rxpfc_time,
    cfg_pause_incr,
    csr_pause_clear,
    pause_paused,
    pause_timer,
    pause_accum
);

  parameter NUM_PORTS = 4;
  parameter NUM_PRIOS = 8;

  `include "bv_sched_defs.vh"

  localparam NUM_QUEUES = NUM_PORTS * NUM_PRIOS;

  input clk;
  input rst_n;
  input [NUM_PORTS-1:0] rxpfc_valid;
  input [NUM_PORTS*PFC_CLASSES-1:0] rxpfc_class_en;
  input [NUM_PORTS*PFC_CLASSES*PAUSE_W-1:0] rxpfc_time;
  input [NUM_PORTS*INCR_W-1:0] cfg_pause_incr;
  input [NUM_QUEUES-1:0] csr_pause_clear;
  input [NUM_QUEUES-1:0] pause_paused;
  input [NUM_QUEUES*PAUSE_W-1:0] pause_timer;
  input [NUM_PORTS*INCR_W-1:0] pause_accum;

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

  // the previous cycle is known from the second edge after reset
  reg history;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history <= 1'b0;
    end else begin
      history <= 1'b1;
    end
  end

  // specification model of the timers, shared with the formal harness
  wire [NUM_QUEUES*PAUSE_W-1:0] timer_expected;

  bv_sched_pause_model #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PRIOS(NUM_PRIOS)
  ) u_model (
      .clk            (clk),
      .rst_n          (rst_n),
      .rxpfc_valid    (rxpfc_valid),
      .rxpfc_class_en (rxpfc_class_en),
      .rxpfc_time     (rxpfc_time),
      .cfg_pause_incr (cfg_pause_incr),
      .csr_pause_clear(csr_pause_clear),
      .timer_expected (timer_expected)
  );

  // accumulator and tick per port, from the timers of the cycle before
  wire [NUM_PORTS-1:0] tick_prev;

  genvar port;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
      wire [INCR_W-1:0] accum;
      wire active;
      reg [INCR_W-1:0] accum_prev;
      reg [INCR_W-1:0] incr_prev;
      reg active_prev;
      wire [INCR_W:0] accum_sum_prev;

      assign accum  = pause_accum[port*INCR_W+:INCR_W];
      assign active = (pause_timer[port*NUM_PRIOS*PAUSE_W+:NUM_PRIOS*PAUSE_W] != 0);

      always @(posedge clk) begin
        accum_prev  <= accum;
        incr_prev   <= cfg_pause_incr[port*INCR_W+:INCR_W];
        active_prev <= active;
      end

      assign accum_sum_prev  = {1'b0, accum_prev} + {1'b0, incr_prev};
      assign tick_prev[port] = active_prev && accum_sum_prev[INCR_W];

      a_accum_idle :
      assert property (@(posedge clk) disable iff (!checking)
          history && !active_prev |-> accum == accum_prev)
      else $error("bv_sched_pause: port %0d accumulator moved with every timer at zero", port);

      a_accum_add :
      assert property (@(posedge clk) disable iff (!checking)
          history && active_prev |-> accum == accum_sum_prev[INCR_W-1:0])
      else $error("bv_sched_pause: port %0d accumulator did not add its increment", port);
    end
  endgenerate

  // timers
  genvar i;
  generate
    for (i = 0; i < NUM_QUEUES; i = i + 1) begin : g_queue
      localparam PORT = i / NUM_PRIOS;
      localparam CLASS = PORT * PFC_CLASSES + i % NUM_PRIOS;

      wire [PAUSE_W-1:0] timer;
      reg [PAUSE_W-1:0] timer_prev;
      reg [PAUSE_W-1:0] time_prev;
      reg load_prev;
      reg clear_prev;

      assign timer = pause_timer[i*PAUSE_W+:PAUSE_W];

      always @(posedge clk) begin
        timer_prev <= timer;
        time_prev  <= rxpfc_time[CLASS*PAUSE_W+:PAUSE_W];
        load_prev  <= rxpfc_valid[PORT] && rxpfc_class_en[CLASS];
        clear_prev <= csr_pause_clear[i];
      end

      a_paused :
      assert property (@(posedge clk) disable iff (!checking) pause_paused[i] == (timer != 0))
      else $error("bv_sched_pause: queue %0d paused does not follow the timer", i);

      a_frame_load :
      assert property (@(posedge clk) disable iff (!checking)
          history && load_prev |-> timer == time_prev)
      else $error("bv_sched_pause: queue %0d timer %0d, frame time %0d", i, timer, time_prev);

      a_clear :
      assert property (@(posedge clk) disable iff (!checking)
          history && !load_prev && clear_prev |-> timer == 0)
      else $error("bv_sched_pause: queue %0d timer %0d after a clear", i, timer);

      a_zero_holds :
      assert property (@(posedge clk) disable iff (!checking)
          history && !load_prev && timer_prev == 0 |-> timer == 0)
      else $error("bv_sched_pause: queue %0d timer left zero without a frame", i);

      a_tick_only :
      assert property (@(posedge clk) disable iff (!checking)
          history && !load_prev && !clear_prev |->
          timer == ((tick_prev[PORT] && timer_prev != 0) ? timer_prev - 1'b1 : timer_prev))
      else
        $error(
            "bv_sched_pause: queue %0d timer %0d from %0d, tick %0b",
            i,
            timer,
            timer_prev,
            tick_prev[PORT]
        );

      a_paused_while_timer :
      assert property (@(posedge clk) disable iff (!checking)
          pause_paused[i] == (timer_expected[i*PAUSE_W+:PAUSE_W] != 0))
      else
        $error(
            "bv_sched_pause: queue %0d paused %0b, timer %0d expected",
            i,
            pause_paused[i],
            timer_expected[i*PAUSE_W+:PAUSE_W]
        );

      a_timer_expected :
      assert property (@(posedge clk) disable iff (!checking)
          timer == timer_expected[i*PAUSE_W+:PAUSE_W])
      else
        $error(
            "bv_sched_pause: queue %0d timer %0d, %0d expected",
            i,
            timer,
            timer_expected[i*PAUSE_W+:PAUSE_W]
        );
    end
  endgenerate

  // reset value
  a_reset_timers :
  assert property (@(posedge clk) disable iff (!checking)
      !history |-> pause_timer == {NUM_QUEUES{PAUSE_MAX}} && pause_accum == 0)
  else $error("bv_sched_pause: timers or accumulators off their reset values");

endmodule

bind bv_sched_pause bv_sched_pause_checker #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_PRIOS(NUM_PRIOS)
) u_bv_sched_pause_checker (
    .clk(clk),
    .rst_n(rst_n),
    .rxpfc_valid(rxpfc_valid),
    .rxpfc_class_en(rxpfc_class_en),
    .rxpfc_time(rxpfc_time),
    .cfg_pause_incr(cfg_pause_incr),
    .csr_pause_clear(csr_pause_clear),
    .pause_paused(pause_paused),
    .pause_timer(pause_timer),
    .pause_accum(pause_accum)
);
