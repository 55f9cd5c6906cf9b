module bv_ecn_lfsr (
    clk,
    rst_n,
    lfsr_en,
    lfsr_advance,
    lfsr_word
);

  parameter NUM_PORTS = 4;
  parameter NUM_PRIOS = 8;
  parameter NUM_CELLS = 16384;
  parameter LANE = 0;

  `include "bv_defs.vh"
  `include "bv_widths.vh"

  localparam [PROB_W-1:0] SEED = (LANE == 0) ? LFSR_SEED_0 : LFSR_SEED_1;

  input clk;
  input rst_n;
  input lfsr_en;
  input lfsr_advance;
  output [PROB_W-1:0] lfsr_word;

  // galois steps of one leap
  function [PROB_W-1:0] leap;
    input [PROB_W-1:0] word;
    integer step;
    begin
      leap = word;
      for (step = 0; step < LFSR_LEAP; step = step + 1) begin
        leap = {1'b0, leap[PROB_W-1:1]} ^ (leap[0] ? LFSR_POLY : {PROB_W{1'b0}});
      end
    end
  endfunction

  wire lfsr_gclk;

  bv_clk_gate u_gate (
      .clk(clk),
      .en(lfsr_en),
      .test_en(1'b0),
      .gclk(lfsr_gclk)
  );

  reg [PROB_W-1:0] lfsr_q;

  always @(posedge lfsr_gclk or negedge rst_n) begin
    if (!rst_n) begin
      lfsr_q <= SEED;
    end else if (lfsr_advance) begin
      lfsr_q <= leap(lfsr_q);
    end
  end

  assign lfsr_word = lfsr_q;

endmodule
