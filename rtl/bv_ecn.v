module bv_ecn (
    clk,
    rst_n,
    cfg_curve_k,
    cfg_curve_p,
    cfg_curve_slope,
    csr_commit,
    adm_rel_valid_s3,
    adm_rel_error_s3,
    adm_rel_ect_s3,
    adm_rel_queue_s3,
    adm_rel_ecn_en_s3,
    adm_rel_ewma_en_s3,
    adm_rel_curve_s3,
    adm_rel_tag_s3,
    adm_ewma_weight_s3,
    acct_rel_depth_s3,
    acct_rel_depth_end_s3,
    ecn_rsp_valid_s5,
    ecn_rsp_mark_s5,
    ecn_rsp_error_s5,
    ecn_rsp_tag_s5,
    ecn_mark_valid_s5,
    ecn_mark_queue_s5,
    ecn_q_ewma,
    pwr_curve_pend_en,
    pwr_curve_batch_en,
    pwr_ewma_en,
    pwr_rel_s4_en,
    pwr_rel_s5_en,
    pwr_curve_s4_en,
    pwr_curve_s5_en,
    pwr_lfsr_en
);

  parameter NUM_PORTS = 4;
  parameter NUM_PRIOS = 8;
  parameter NUM_CELLS = 16384;

  `include "bv_defs.vh"
  `include "bv_widths.vh"

  localparam NUM_LANES = 2;
  localparam CURVE_K_W = NUM_CURVES * (NUM_SEGS + 1) * CNT_W;
  localparam CURVE_P_W = NUM_CURVES * NUM_SEGS * PROB_W;
  localparam CURVE_SLOPE_W = NUM_CURVES * NUM_SEGS * SLOPE_W;
  localparam [EWMA_WEIGHT_W-1:0] FRAC_SHIFT = EWMA_FRAC;

  input clk;
  input rst_n;
  input [CURVE_K_W-1:0] cfg_curve_k;
  input [CURVE_P_W-1:0] cfg_curve_p;
  input [CURVE_SLOPE_W-1:0] cfg_curve_slope;
  input csr_commit;
  input [NUM_LANES-1:0] adm_rel_valid_s3;
  input [NUM_LANES*RERR_W-1:0] adm_rel_error_s3;
  input [NUM_LANES-1:0] adm_rel_ect_s3;
  input [NUM_LANES*QIDX_W-1:0] adm_rel_queue_s3;
  input [NUM_LANES-1:0] adm_rel_ecn_en_s3;
  input [NUM_LANES-1:0] adm_rel_ewma_en_s3;
  input [NUM_LANES*CURVE_SEL_W-1:0] adm_rel_curve_s3;
  input [NUM_LANES*TAG_W-1:0] adm_rel_tag_s3;
  input [EWMA_WEIGHT_W-1:0] adm_ewma_weight_s3;
  input [NUM_LANES*CNT_W-1:0] acct_rel_depth_s3;
  input [NUM_LANES*CNT_W-1:0] acct_rel_depth_end_s3;
  output [NUM_LANES-1:0] ecn_rsp_valid_s5;
  output [NUM_LANES-1:0] ecn_rsp_mark_s5;
  output [NUM_LANES*RERR_W-1:0] ecn_rsp_error_s5;
  output [NUM_LANES*TAG_W-1:0] ecn_rsp_tag_s5;
  output [NUM_LANES-1:0] ecn_mark_valid_s5;
  output [NUM_LANES*QIDX_W-1:0] ecn_mark_queue_s5;
  output [NUM_QUEUES*EWMA_W-1:0] ecn_q_ewma;
  input pwr_curve_pend_en;
  input pwr_curve_batch_en;
  input [NUM_QUEUES-1:0] pwr_ewma_en;
  input [NUM_LANES-1:0] pwr_rel_s4_en;
  input [NUM_LANES-1:0] pwr_rel_s5_en;
  input [NUM_LANES-1:0] pwr_curve_s4_en;
  input [NUM_LANES-1:0] pwr_curve_s5_en;
  input [NUM_LANES-1:0] pwr_lfsr_en;

  // curve set of the batch in s4
  reg commit_q1;
  reg commit_q2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_q1 <= 1'b0;
      commit_q2 <= 1'b0;
    end else begin
      commit_q1 <= csr_commit;
      commit_q2 <= commit_q1;
    end
  end

  // A commit can follow another by two cycles, which would overwrite a single
  // delayed copy before the older set's last batch reaches s4. The pending copy
  // holds the newer set until then.
  wire pend_gclk;

  bv_clk_gate u_pend_gate (
      .clk(clk),
      .en(pwr_curve_pend_en),
      .test_en(1'b0),
      .gclk(pend_gclk)
  );

  reg [CURVE_K_W-1:0] pend_curve_k;
  reg [CURVE_P_W-1:0] pend_curve_p;
  reg [CURVE_SLOPE_W-1:0] pend_curve_slope;

  always @(posedge pend_gclk or negedge rst_n) begin
    if (!rst_n) begin
      pend_curve_k <= {CURVE_K_W{1'b0}};
      pend_curve_p <= {CURVE_P_W{1'b0}};
      pend_curve_slope <= {CURVE_SLOPE_W{1'b0}};
    end else if (csr_commit) begin
      pend_curve_k <= cfg_curve_k;
      pend_curve_p <= cfg_curve_p;
      pend_curve_slope <= cfg_curve_slope;
    end
  end

  wire batch_gclk;

  bv_clk_gate u_batch_gate (
      .clk(clk),
      .en(pwr_curve_batch_en),
      .test_en(1'b0),
      .gclk(batch_gclk)
  );

  reg [CURVE_K_W-1:0] batch_curve_k;
  reg [CURVE_P_W-1:0] batch_curve_p;
  reg [CURVE_SLOPE_W-1:0] batch_curve_slope;

  always @(posedge batch_gclk or negedge rst_n) begin
    if (!rst_n) begin
      batch_curve_k <= {CURVE_K_W{1'b0}};
      batch_curve_p <= {CURVE_P_W{1'b0}};
      batch_curve_slope <= {CURVE_SLOPE_W{1'b0}};
    end else if (commit_q2) begin
      batch_curve_k <= pend_curve_k;
      batch_curve_p <= pend_curve_p;
      batch_curve_slope <= pend_curve_slope;
    end
  end

  // ewma shift of the batch
  wire [EWMA_WEIGHT_W-1:0] ewma_shift;

  assign ewma_shift = FRAC_SHIFT - adm_ewma_weight_s3;

  wire [NUM_LANES-1:0] lane_compare_s3;
  wire [NUM_LANES-1:0] lane_ewma_update;
  wire [NUM_LANES*EWMA_W-1:0] lane_ewma_next;
  wire [NUM_LANES-1:0] lane_compare_s5;
  wire [NUM_LANES*PROB_W-1:0] lane_lfsr;

  genvar lane;
  generate
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_lane
      wire ok_s3;
      wire [QIDX_W-1:0] queue_s3;
      wire [EWMA_W-1:0] ewma;
      wire [CNT_W-1:0] ewma_depth;
      wire [CNT_W-1:0] depth_s3;
      wire [CNT_W-1:0] depth_end_s3;
      wire [EWMA_W-1:0] ewma_keep;

      assign ok_s3 = adm_rel_valid_s3[lane] && (adm_rel_error_s3[lane*RERR_W+:RERR_W] == RERR_NONE);
      assign lane_compare_s3[lane] = ok_s3 && adm_rel_ect_s3[lane] && adm_rel_ecn_en_s3[lane];
      assign lane_ewma_update[lane] = ok_s3 && adm_rel_ewma_en_s3[lane];

      // depth select, average read before its update
      assign queue_s3 = adm_rel_queue_s3[lane*QIDX_W+:QIDX_W];
      assign ewma = ecn_q_ewma[queue_s3*EWMA_W+:EWMA_W];
      assign ewma_depth = ewma[EWMA_W-1:EWMA_FRAC];
      assign depth_s3 = adm_rel_ewma_en_s3[lane] ? ewma_depth :
          acct_rel_depth_s3[lane*CNT_W+:CNT_W];

      // ewma update, with the late end-of-batch depth in the last add only
      assign depth_end_s3 = acct_rel_depth_end_s3[lane*CNT_W+:CNT_W];
      assign ewma_keep = ewma - ({{EWMA_FRAC{1'b0}}, ewma_depth} << ewma_shift);
      assign lane_ewma_next[lane*EWMA_W+:EWMA_W] = ewma_keep +
          ({{EWMA_FRAC{1'b0}}, depth_end_s3} << ewma_shift);

      // stage s4
      wire s4_gclk;

      bv_clk_gate u_s4_gate (
          .clk(clk),
          .en(pwr_rel_s4_en[lane]),
          .test_en(1'b0),
          .gclk(s4_gclk)
      );

      reg valid_s4;
      reg compare_s4;

      always @(posedge s4_gclk or negedge rst_n) begin
        if (!rst_n) begin
          valid_s4   <= 1'b0;
          compare_s4 <= 1'b0;
        end else if (adm_rel_valid_s3[lane] || valid_s4) begin
          valid_s4   <= adm_rel_valid_s3[lane];
          compare_s4 <= lane_compare_s3[lane];
        end
      end

      reg [RERR_W-1:0] error_s4;
      reg [ TAG_W-1:0] tag_s4;
      reg [QIDX_W-1:0] queue_s4;

      always @(posedge s4_gclk) begin
        if (adm_rel_valid_s3[lane]) begin
          error_s4 <= adm_rel_error_s3[lane*RERR_W+:RERR_W];
          tag_s4   <= adm_rel_tag_s3[lane*TAG_W+:TAG_W];
          queue_s4 <= queue_s3;
        end
      end

      // stage s5
      wire s5_gclk;

      bv_clk_gate u_s5_gate (
          .clk(clk),
          .en(pwr_rel_s5_en[lane]),
          .test_en(1'b0),
          .gclk(s5_gclk)
      );

      reg valid_s5;
      reg compare_s5;

      always @(posedge s5_gclk or negedge rst_n) begin
        if (!rst_n) begin
          valid_s5   <= 1'b0;
          compare_s5 <= 1'b0;
        end else if (valid_s4 || valid_s5) begin
          valid_s5   <= valid_s4;
          compare_s5 <= compare_s4;
        end
      end

      reg [RERR_W-1:0] error_s5;
      reg [ TAG_W-1:0] tag_s5;
      reg [QIDX_W-1:0] queue_s5;

      always @(posedge s5_gclk) begin
        if (valid_s4) begin
          error_s5 <= error_s4;
          tag_s5   <= tag_s4;
          queue_s5 <= queue_s4;
        end
      end

      // curve
      wire [PROB_W-1:0] prob_s5;

      bv_ecn_curve #(
          .NUM_PORTS(NUM_PORTS),
          .NUM_PRIOS(NUM_PRIOS),
          .NUM_CELLS(NUM_CELLS)
      ) u_curve (
          .clk(clk),
          .curve_s4_en(pwr_curve_s4_en[lane]),
          .curve_s5_en(pwr_curve_s5_en[lane]),
          .curve_eval_s3(lane_compare_s3[lane]),
          .curve_sel_s3(adm_rel_curve_s3[lane*CURVE_SEL_W+:CURVE_SEL_W]),
          .curve_depth_s3(depth_s3),
          .batch_curve_k(batch_curve_k),
          .batch_curve_p(batch_curve_p),
          .batch_curve_slope(batch_curve_slope),
          .curve_eval_s4(compare_s4),
          .curve_prob_s5(prob_s5)
      );

      // lfsr compare and mark
      wire mark_s5;

      assign lane_compare_s5[lane] = compare_s5;

      bv_ecn_lfsr #(
          .NUM_PORTS(NUM_PORTS),
          .NUM_PRIOS(NUM_PRIOS),
          .NUM_CELLS(NUM_CELLS),
          .LANE(lane)
      ) u_lfsr (
          .clk(clk),
          .rst_n(rst_n),
          .lfsr_en(pwr_lfsr_en[lane]),
          .lfsr_advance(lane_compare_s5[lane]),
          .lfsr_word(lane_lfsr[lane*PROB_W+:PROB_W])
      );

      assign mark_s5 = lane_compare_s5[lane] && (lane_lfsr[lane*PROB_W+:PROB_W] <= prob_s5);

      assign ecn_rsp_valid_s5[lane] = valid_s5;
      assign ecn_rsp_mark_s5[lane] = mark_s5;
      assign ecn_rsp_error_s5[lane*RERR_W+:RERR_W] = error_s5;
      assign ecn_rsp_tag_s5[lane*TAG_W+:TAG_W] = tag_s5;
      assign ecn_mark_valid_s5[lane] = mark_s5;
      assign ecn_mark_queue_s5[lane*QIDX_W+:QIDX_W] = queue_s5;
    end
  endgenerate

  // ewma registers, one update per queue and batch
  wire [NUM_QUEUES-1:0] ewma_update;

  genvar queue;
  generate
    for (queue = 0; queue < NUM_QUEUES; queue = queue + 1) begin : g_queue
      localparam [QIDX_W-1:0] QUEUE_ID = queue;

      wire hit_lane0;
      wire hit_lane1;
      wire ewma_gclk;
      reg [EWMA_W-1:0] ewma_q;

      assign hit_lane0 = lane_ewma_update[0] && (adm_rel_queue_s3[0+:QIDX_W] == QUEUE_ID);
      assign hit_lane1 = lane_ewma_update[1] && (adm_rel_queue_s3[QIDX_W+:QIDX_W] == QUEUE_ID);
      assign ewma_update[queue] = hit_lane0 || hit_lane1;

      bv_clk_gate u_ewma_gate (
          .clk(clk),
          .en(pwr_ewma_en[queue]),
          .test_en(1'b0),
          .gclk(ewma_gclk)
      );

      // both lanes on one queue compute the same value, lane 0 is taken
      always @(posedge ewma_gclk or negedge rst_n) begin
        if (!rst_n) begin
          ewma_q <= {EWMA_W{1'b0}};
        end else if (ewma_update[queue]) begin
          ewma_q <= hit_lane0 ? lane_ewma_next[0+:EWMA_W] : lane_ewma_next[EWMA_W+:EWMA_W];
        end
      end

      assign ecn_q_ewma[queue*EWMA_W+:EWMA_W] = ewma_q;
    end
  endgenerate

endmodule
