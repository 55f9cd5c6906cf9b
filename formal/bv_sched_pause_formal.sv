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

  // pause quanta of each port, counted apart from the design
  wire [NUM_QUEUES*PAUSE_W-1:0] timer_expected;
  wire [NUM_PORTS-1:0] tick;

  genvar port;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
      reg [INCR_W-1:0] accum;
      wire running = (timer_expected[port*NUM_PRIOS*PAUSE_W+:NUM_PRIOS*PAUSE_W] != 0);
      wire [INCR_W:0] accum_sum = {1'b0, accum} + {1'b0, cfg_pause_incr[port*INCR_W+:INCR_W]};

      assign tick[port] = running && accum_sum[INCR_W];

      always @(posedge clk) begin
        if (!rst_n) begin
          accum <= {INCR_W{1'b0}};
        end else if (running) begin
          accum <= accum_sum[INCR_W-1:0];
        end
      end
    end
  endgenerate

  // timers: a frame, else a clear, else a tick
  genvar i;
  generate
    for (i = 0; i < NUM_QUEUES; i = i + 1) begin : g_queue
      localparam PORT = i / NUM_PRIOS;
      localparam CLASS = PORT * PFC_CLASSES + i % NUM_PRIOS;

      reg [PAUSE_W-1:0] timer;

      always @(posedge clk) begin
        if (!rst_n) begin
          timer <= PAUSE_MAX;
        end else if (rxpfc_valid[PORT] && rxpfc_class_en[CLASS]) begin
          timer <= rxpfc_time[CLASS*PAUSE_W+:PAUSE_W];
        end else if (csr_pause_clear[i]) begin
          timer <= {PAUSE_W{1'b0}};
        end else if (tick[PORT] && timer != 0) begin
          timer <= timer - 1'b1;
        end
      end

      assign timer_expected[i*PAUSE_W+:PAUSE_W] = timer;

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
