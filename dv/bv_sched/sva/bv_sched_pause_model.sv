module bv_sched_pause_model (
    clk,
    rst_n,
    rxpfc_valid,
    rxpfc_class_en,
    rxpfc_time,
    cfg_pause_incr,
    csr_pause_clear,
    timer_expected
);

  parameter NUM_PORTS = 4;
  parameter NUM_PRIOS = 8;

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_sched_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NUM_QUEUES = NUM_PORTS * NUM_PRIOS;

  input clk;
  input rst_n;
  input [NUM_PORTS-1:0] rxpfc_valid;
  input [NUM_PORTS*PFC_CLASSES-1:0] rxpfc_class_en;
  input [NUM_PORTS*PFC_CLASSES*PAUSE_W-1:0] rxpfc_time;
  input [NUM_PORTS*INCR_W-1:0] cfg_pause_incr;
  input [NUM_QUEUES-1:0] csr_pause_clear;
  output [NUM_QUEUES*PAUSE_W-1:0] timer_expected;

  // pause quanta of each port, counted apart from the design
  wire [NUM_PORTS-1:0] tick;

  genvar port;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
      reg [INCR_W-1:0] accum;
      wire running = (timer_expected[port*NUM_PRIOS*PAUSE_W+:NUM_PRIOS*PAUSE_W] != 0);
      wire [INCR_W:0] accum_sum = {1'b0, accum} + {1'b0, cfg_pause_incr[port*INCR_W+:INCR_W]};

      assign tick[port] = running && accum_sum[INCR_W];

      always @(posedge clk or negedge rst_n) begin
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

      always @(posedge clk or negedge rst_n) begin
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
    end
  endgenerate

endmodule
