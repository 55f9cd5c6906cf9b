module bv_sched_pause_formal (
    clk,
    rst_n,
    rxpfc_valid,
    rxpfc_class_en,
    rxpfc_time,
    cfg_pause_incr,
    csr_pause_clear
);

  localparam NUM_PORTS = 2;
  localparam NUM_PRIOS = 4;

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_sched_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NUM_QUEUES = NUM_PORTS * NUM_PRIOS;

  input wire clk;
  input wire rst_n;
  input wire [NUM_PORTS-1:0] rxpfc_valid;
  input wire [NUM_PORTS*PFC_CLASSES-1:0] rxpfc_class_en;
  input wire [NUM_PORTS*PFC_CLASSES*PAUSE_W-1:0] rxpfc_time;
  input wire [NUM_PORTS*INCR_W-1:0] cfg_pause_incr;
  input wire [NUM_QUEUES-1:0] csr_pause_clear;

  wire [NUM_QUEUES-1:0] pause_paused;
  wire [NUM_QUEUES*PAUSE_W-1:0] pause_timer;

  bv_sched_pause #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PRIOS(NUM_PRIOS)
  ) u_pause (
      .clk            (clk),
      .rst_n          (rst_n),
      .rxpfc_valid    (rxpfc_valid),
      .rxpfc_class_en (rxpfc_class_en),
      .rxpfc_time     (rxpfc_time),
      .cfg_pause_incr (cfg_pause_incr),
      .csr_pause_clear(csr_pause_clear),
      .pause_paused   (pause_paused),
      .pause_timer    (pause_timer)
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

  // specification model of the timers, shared with the bound checker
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

  genvar i;
  generate
    for (i = 0; i < NUM_QUEUES; i = i + 1) begin : g_queue
      wire [PAUSE_W-1:0] timer = timer_expected[i*PAUSE_W+:PAUSE_W];

      always @(*) begin
        if (started && rst_n) begin
          // paused exactly while the timer of the specification runs
          assert (pause_paused[i] == (timer != 0));
          assert (pause_timer[i*PAUSE_W+:PAUSE_W] == timer);
        end
      end
    end
  endgenerate

endmodule
