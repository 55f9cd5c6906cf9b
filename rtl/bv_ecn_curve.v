module bv_ecn_curve (
    clk,
    curve_s4_en,
    curve_s5_en,
    curve_eval_s3,
    curve_sel_s3,
    curve_depth_s3,
    batch_curve_k,
    batch_curve_p,
    batch_curve_slope,
    curve_eval_s4,
    curve_prob_s5
);

  parameter NUM_PORTS = 4;
  parameter NUM_PRIOS = 8;
  parameter NUM_CELLS = 16384;

  `include "bv_defs.vh"
  `include "bv_widths.vh"

  localparam NUM_KNEES = NUM_SEGS + 1;
  localparam DIFF_W = CNT_W + 1;
  localparam SET_K_W = NUM_KNEES * CNT_W;
  localparam SET_P_W = NUM_SEGS * PROB_W;
  localparam SET_SLOPE_W = NUM_SEGS * SLOPE_W;
  localparam SHIFT_MAX = (1 << SLOPE_SHIFT_W) - 1;
  localparam TERM_W = CNT_W + SHIFT_MAX;
  localparam SUM_W = TERM_W + 2;
  localparam [PROB_W-1:0] PROB_FULL = {PROB_W{1'b1}};

  input clk;
  input curve_s4_en;
  input curve_s5_en;
  input curve_eval_s3;
  input [CURVE_SEL_W-1:0] curve_sel_s3;
  input [CNT_W-1:0] curve_depth_s3;
  input [NUM_CURVES*SET_K_W-1:0] batch_curve_k;
  input [NUM_CURVES*SET_P_W-1:0] batch_curve_p;
  input [NUM_CURVES*SET_SLOPE_W-1:0] batch_curve_slope;
  input curve_eval_s4;
  output [PROB_W-1:0] curve_prob_s5;

  // one slope term applied to the offset
  function [TERM_W-1:0] slope_term;
    input [CNT_W-1:0] offset;
    input [SLOPE_TERM_W-1:0] term;
    reg [TERM_W-1:0] wide;
    begin
      wide = {{SHIFT_MAX{1'b0}}, offset};
      if (!term[SLOPE_EN_BIT]) begin
        slope_term = {TERM_W{1'b0}};
      end else if (term[SLOPE_RIGHT_BIT]) begin
        slope_term = wide >> term[SLOPE_SHIFT_W-1:0];
      end else begin
        slope_term = wide << term[SLOPE_SHIFT_W-1:0];
      end
    end
  endfunction

  // curve of this release
  wire [SET_K_W-1:0] knee;
  wire [SET_P_W-1:0] start;
  wire [SET_SLOPE_W-1:0] slope;

  assign knee  = batch_curve_k[curve_sel_s3*SET_K_W+:SET_K_W];
  assign start = batch_curve_p[curve_sel_s3*SET_P_W+:SET_P_W];
  assign slope = batch_curve_slope[curve_sel_s3*SET_SLOPE_W+:SET_SLOPE_W];

  // breakpoint compares
  wire [NUM_KNEES*DIFF_W-1:0] knee_diff;
  wire [NUM_KNEES-1:0] knee_reached;

  genvar k;
  generate
    for (k = 0; k < NUM_KNEES; k = k + 1) begin : g_knee
      assign knee_diff[k*DIFF_W+:DIFF_W] = {1'b0, curve_depth_s3} - {1'b0, knee[k*CNT_W+:CNT_W]};
      assign knee_reached[k] = !knee_diff[k*DIFF_W+CNT_W];
    end
  endgenerate

  // segment select, both ends as flat segments
  reg [CNT_W-1:0] seg_offset;
  reg [PROB_W-1:0] seg_start;
  reg [SLOPE_W-1:0] seg_slope;
  integer seg;

  always @* begin
    seg_offset = {CNT_W{1'b0}};
    seg_start  = {PROB_W{1'b0}};
    seg_slope  = {SLOPE_W{1'b0}};
    for (seg = 0; seg < NUM_SEGS; seg = seg + 1) begin
      if (knee_reached[seg]) begin
        seg_offset = knee_diff[seg*DIFF_W+:CNT_W];
        seg_start  = start[seg*PROB_W+:PROB_W];
        seg_slope  = slope[seg*SLOPE_W+:SLOPE_W];
      end
    end
    if (knee_reached[NUM_SEGS]) begin
      seg_offset = {CNT_W{1'b0}};
      seg_start  = PROB_FULL;
      seg_slope  = {SLOPE_W{1'b0}};
    end
    if (!knee_reached[0]) begin
      seg_offset = {CNT_W{1'b0}};
      seg_start  = {PROB_W{1'b0}};
      seg_slope  = {SLOPE_W{1'b0}};
    end
  end

  wire s4_gclk;

  bv_clk_gate u_s4_gate (
      .clk(clk),
      .en(curve_s4_en),
      .test_en(1'b0),
      .gclk(s4_gclk)
  );

  reg [  CNT_W-1:0] offset_s4;
  reg [ PROB_W-1:0] start_s4;
  reg [SLOPE_W-1:0] slope_s4;

  always @(posedge s4_gclk) begin
    if (curve_eval_s3) begin
      offset_s4 <= seg_offset;
      start_s4  <= seg_start;
      slope_s4  <= seg_slope;
    end
  end

  // shift-add and saturation
  wire [TERM_W-1:0] term_low;
  wire [TERM_W-1:0] term_high;
  wire [ SUM_W-1:0] prob_sum;
  wire [PROB_W-1:0] prob;

  assign term_low = slope_term(offset_s4, slope_s4[SLOPE_TERM_W-1:0]);
  assign term_high = slope_term(offset_s4, slope_s4[SLOPE_W-1:SLOPE_TERM_W]);
  assign prob_sum = {2'b00, term_low} + {2'b00, term_high} + {{(SUM_W - PROB_W) {1'b0}}, start_s4};
  assign prob = (|prob_sum[SUM_W-1:PROB_W]) ? PROB_FULL : prob_sum[PROB_W-1:0];

  wire s5_gclk;

  bv_clk_gate u_s5_gate (
      .clk(clk),
      .en(curve_s5_en),
      .test_en(1'b0),
      .gclk(s5_gclk)
  );

  reg [PROB_W-1:0] prob_s5;

  always @(posedge s5_gclk) begin
    if (curve_eval_s4) begin
      prob_s5 <= prob;
    end
  end

  assign curve_prob_s5 = prob_s5;

endmodule
