module bv_ecn_checker (
    clk,
    rst_n,
    cfg_curve_k,
    cfg_curve_p,
    cfg_curve_slope,
    csr_commit,
    batch_curve_k,
    batch_curve_p,
    batch_curve_slope,
    adm_rel_valid_s3,
    adm_rel_error_s3,
    adm_ewma_weight_s3,
    lane_compare_s3,
    lane_compare_s5,
    lane_lfsr,
    ewma_update,
    ecn_q_ewma,
    ecn_rsp_valid_s5,
    ecn_rsp_mark_s5,
    ecn_rsp_error_s5,
    ecn_mark_valid_s5
);

  parameter NUM_PORTS = 4;
  parameter NUM_PRIOS = 8;
  parameter NUM_CELLS = 16384;

  // shared include, most of its constants belong to other units
  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_widths.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NUM_LANES = 2;
  localparam CURVE_K_W = NUM_CURVES * (NUM_SEGS + 1) * CNT_W;
  localparam CURVE_P_W = NUM_CURVES * NUM_SEGS * PROB_W;
  localparam CURVE_SLOPE_W = NUM_CURVES * NUM_SEGS * SLOPE_W;
  localparam AGE_W = 2;
  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};

  input clk;
  input rst_n;
  input [CURVE_K_W-1:0] cfg_curve_k;
  input [CURVE_P_W-1:0] cfg_curve_p;
  input [CURVE_SLOPE_W-1:0] cfg_curve_slope;
  input csr_commit;
  input [CURVE_K_W-1:0] batch_curve_k;
  input [CURVE_P_W-1:0] batch_curve_p;
  input [CURVE_SLOPE_W-1:0] batch_curve_slope;
  input [NUM_LANES-1:0] adm_rel_valid_s3;
  input [NUM_LANES*RERR_W-1:0] adm_rel_error_s3;
  input [EWMA_WEIGHT_W-1:0] adm_ewma_weight_s3;
  input [NUM_LANES-1:0] lane_compare_s3;
  input [NUM_LANES-1:0] lane_compare_s5;
  input [NUM_LANES*PROB_W-1:0] lane_lfsr;
  input [NUM_QUEUES-1:0] ewma_update;
  input [NUM_QUEUES*EWMA_W-1:0] ecn_q_ewma;
  input [NUM_LANES-1:0] ecn_rsp_valid_s5;
  input [NUM_LANES-1:0] ecn_rsp_mark_s5;
  input [NUM_LANES*RERR_W-1:0] ecn_rsp_error_s5;
  input [NUM_LANES-1:0] ecn_mark_valid_s5;

  // sixteen galois steps, one at a time
  function automatic [PROB_W-1:0] leap(input [PROB_W-1:0] word);
    integer step;
    begin
      leap = word;
      for (step = 0; step < LFSR_LEAP; step = step + 1) begin
        leap = leap[0] ? ((leap >> 1) ^ LFSR_POLY) : (leap >> 1);
      end
    end
  endfunction

  // cycles since reset, up to three
  reg [AGE_W-1:0] age;

  // flops start random in simulation, so nothing is checked before the first reset
  reg reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age <= {AGE_W{1'b0}};
    end else if (age != AGE_MAX) begin
      age <= age + 1'b1;
    end
  end

  // Input history is kept in plain registers rather than $past, because $past
  // of a net declared inside a generate loop returned another iteration's
  // value in simulation.
  reg [CURVE_K_W-1:0] cfg_k_d1;
  reg [CURVE_K_W-1:0] cfg_k_d2;
  reg [CURVE_K_W-1:0] cfg_k_d3;
  reg [CURVE_P_W-1:0] cfg_p_d1;
  reg [CURVE_P_W-1:0] cfg_p_d2;
  reg [CURVE_P_W-1:0] cfg_p_d3;
  reg [CURVE_SLOPE_W-1:0] cfg_slope_d1;
  reg [CURVE_SLOPE_W-1:0] cfg_slope_d2;
  reg [CURVE_SLOPE_W-1:0] cfg_slope_d3;
  reg commit_d1;
  reg [NUM_LANES-1:0] valid_d1;
  reg [NUM_LANES-1:0] valid_d2;
  reg [NUM_LANES-1:0] compare_d1;
  reg [NUM_LANES-1:0] compare_d2;

  always @(posedge clk) begin
    cfg_k_d1 <= cfg_curve_k;
    cfg_k_d2 <= cfg_k_d1;
    cfg_k_d3 <= cfg_k_d2;
    cfg_p_d1 <= cfg_curve_p;
    cfg_p_d2 <= cfg_p_d1;
    cfg_p_d3 <= cfg_p_d2;
    cfg_slope_d1 <= cfg_curve_slope;
    cfg_slope_d2 <= cfg_slope_d1;
    cfg_slope_d3 <= cfg_slope_d2;
    commit_d1 <= csr_commit;
    valid_d1 <= adm_rel_valid_s3;
    valid_d2 <= valid_d1;
    compare_d1 <= lane_compare_s3;
    compare_d2 <= compare_d1;
  end

  wire settled;
  wire cfg_changed;
  wire batch_matches;

  assign settled = age != {AGE_W{1'b0}};
  assign cfg_changed = cfg_curve_k != cfg_k_d1 || cfg_curve_p != cfg_p_d1 ||
      cfg_curve_slope != cfg_slope_d1;
  assign batch_matches = batch_curve_k == cfg_k_d3 && batch_curve_p == cfg_p_d3 &&
      batch_curve_slope == cfg_slope_d3;

  // disable iff samples the asynchronous reset, which is intended here
  /* verilator lint_off SYNCASYNCNET */

  // configuration sets
  a_commit_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(settled && csr_commit && commit_d1));

  a_cfg_with_commit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) settled && cfg_changed |-> csr_commit);

  a_curve_aligned :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) age == AGE_MAX |-> batch_matches);

  c_commit_two_apart :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) csr_commit ##2 csr_commit);

  // batch fields
  a_weight_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      |adm_rel_valid_s3 |-> adm_ewma_weight_s3 <= EWMA_WEIGHT_MAX);

  // response timing
  a_rsp_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) age >= 2 |-> ecn_rsp_valid_s5 == valid_d2);

  a_compare_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) age >= 2 |-> lane_compare_s5 == compare_d2);

  a_mark_stat :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ecn_mark_valid_s5 == ecn_rsp_mark_s5);

  genvar lane;
  generate
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_lane
      wire [PROB_W-1:0] lfsr;
      wire [RERR_W-1:0] error_s3;
      wire [RERR_W-1:0] error_s5;
      reg [PROB_W-1:0] lfsr_prev;
      reg compare_prev;
      wire [PROB_W-1:0] lfsr_leap;

      assign lfsr = lane_lfsr[lane*PROB_W+:PROB_W];
      assign error_s3 = adm_rel_error_s3[lane*RERR_W+:RERR_W];
      assign error_s5 = ecn_rsp_error_s5[lane*RERR_W+:RERR_W];
      assign lfsr_leap = leap(lfsr_prev);

      always @(posedge clk) begin
        lfsr_prev <= lfsr;
        compare_prev <= lane_compare_s5[lane];
      end

      // error codes
      a_error_code :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
          adm_rel_valid_s3[lane] |-> error_s3 inside {RERR_NONE, RERR_MALFORMED, RERR_COUNT});

      // lfsr lane
      a_lfsr_nonzero :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) lfsr != {PROB_W{1'b0}});

      a_lfsr_idle :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
          age >= 2 && !compare_prev |-> lfsr == lfsr_prev);

      a_lfsr_leap :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
          age >= 2 && compare_prev |-> lfsr == lfsr_leap);

      // mark
      a_mark_compared :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
          ecn_rsp_mark_s5[lane] |->
          ecn_rsp_valid_s5[lane] && lane_compare_s5[lane] && error_s5 == RERR_NONE);

      c_mark :
      cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) ecn_rsp_mark_s5[lane]);

      c_compared_unmarked :
      cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
          lane_compare_s5[lane] && !ecn_rsp_mark_s5[lane]);
    end
  endgenerate

  // ewma registers
  genvar queue;
  generate
    for (queue = 0; queue < NUM_QUEUES; queue = queue + 1) begin : g_queue
      wire [EWMA_W-1:0] ewma;
      reg [EWMA_W-1:0] ewma_prev;
      reg update_prev;

      assign ewma = ecn_q_ewma[queue*EWMA_W+:EWMA_W];

      always @(posedge clk) begin
        ewma_prev   <= ewma;
        update_prev <= ewma_update[queue];
      end

      a_ewma_idle :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
          age >= 2 && !update_prev |-> ewma == ewma_prev);

    end
  endgenerate

endmodule

bind bv_ecn bv_ecn_checker #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_PRIOS(NUM_PRIOS),
    .NUM_CELLS(NUM_CELLS)
) u_bv_ecn_checker (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_curve_k(cfg_curve_k),
    .cfg_curve_p(cfg_curve_p),
    .cfg_curve_slope(cfg_curve_slope),
    .csr_commit(csr_commit),
    .batch_curve_k(batch_curve_k),
    .batch_curve_p(batch_curve_p),
    .batch_curve_slope(batch_curve_slope),
    .adm_rel_valid_s3(adm_rel_valid_s3),
    .adm_rel_error_s3(adm_rel_error_s3),
    .adm_ewma_weight_s3(adm_ewma_weight_s3),
    .lane_compare_s3(lane_compare_s3),
    .lane_compare_s5(lane_compare_s5),
    .lane_lfsr(lane_lfsr),
    .ewma_update(ewma_update),
    .ecn_q_ewma(ecn_q_ewma),
    .ecn_rsp_valid_s5(ecn_rsp_valid_s5),
    .ecn_rsp_mark_s5(ecn_rsp_mark_s5),
    .ecn_rsp_error_s5(ecn_rsp_error_s5),
    .ecn_mark_valid_s5(ecn_mark_valid_s5)
);
