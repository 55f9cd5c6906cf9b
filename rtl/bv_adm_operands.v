module bv_adm_operands #(
    parameter NUM_PORTS = 4,
    parameter NUM_PRIOS = 8,
    parameter NUM_CELLS = 16384,
    parameter ROOM_W = 13,
    parameter PART_W = 7
) (
    clk,
    rst_n,
    pwr_enq_s1_en,
    pwr_rel_s1_en,
    pwr_enq_s2_en,
    pwr_rel_s2_en,
    pwr_batch_s1_en,
    pwr_batch_s2_en,
    cfg_shared_size,
    cfg_hdrm_size,
    cfg_ewma_weight,
    cfg_gprof_reserve,
    cfg_gprof_hdrm_limit,
    cfg_gprof_alpha,
    cfg_gprof_lossless,
    cfg_qprof_reserve,
    cfg_qprof_alpha,
    cfg_qprof_ecn_en,
    cfg_qprof_ewma_en,
    cfg_qprof_curve,
    cfg_gsel,
    cfg_qsel,
    top_enq_valid_s0,
    top_enq_in_port_s0,
    top_enq_prio_s0,
    top_enq_out_port_s0,
    top_enq_queue_s0,
    top_enq_len_s0,
    top_enq_tag_s0,
    top_rel_valid_s0,
    top_rel_ect_s0,
    top_rel_in_port_s0,
    top_rel_prio_s0,
    top_rel_out_port_s0,
    top_rel_queue_s0,
    top_rel_len_s0,
    top_rel_tag_s0,
    acct_pool_us_s0,
    acct_pool_uh_s0,
    acct_enq_gr_s1,
    acct_enq_gs_s1,
    acct_enq_gh_s1,
    acct_enq_qr_s1,
    acct_enq_qs_s1,
    acct_rel_gr_s1,
    acct_rel_gs_s1,
    acct_rel_gh_s1,
    acct_rel_qr_s1,
    acct_rel_qs_s1,
    adm_enq_eff_s3,
    adm_enq_gs_s3,
    adm_enq_gh_s3,
    adm_rel_eff_s3,
    adm_rel_gs_s3,
    adm_rel_gh_s3,
    adm_enq_grp_s0,
    adm_enq_que_s0,
    adm_rel_grp_s0,
    adm_rel_que_s0,
    enq_grp_s1,
    enq_que_s1,
    rel_grp_s1,
    rel_que_s1,
    enq_valid_s1,
    rel_valid_s1,
    enq_valid_s2,
    rel_valid_s2,
    enq_malformed_s2,
    enq_len_s2,
    enq_tag_s2,
    enq_grp_s2,
    enq_que_s2,
    enq_in_pidx_s2,
    enq_out_pidx_s2,
    enq_lossless_s2,
    enq_room_gr_s2,
    enq_room_gs_s2,
    enq_room_gh_s2,
    enq_room_qr_s2,
    enq_room_qs_s2,
    enq_grp_match_s2,
    enq_que_match_s2,
    rel_malformed_s2,
    rel_len_s2,
    rel_tag_s2,
    rel_ect_s2,
    rel_grp_s2,
    rel_que_s2,
    rel_in_pidx_s2,
    rel_out_pidx_s2,
    rel_ecn_en_s2,
    rel_ewma_en_s2,
    rel_curve_s2,
    rel_cnt_gt_s2,
    rel_cnt_gh_s2,
    rel_cnt_gs_s2,
    rel_cnt_qt_s2,
    rel_cnt_qs_s2,
    rel_grp_match_s2,
    rel_que_match_s2,
    pool_room_us_s2,
    pool_room_uh_s2,
    enq_same_grp_s2,
    enq_same_que_s2,
    enq_len_pair_s2,
    rel_same_grp_s2,
    rel_same_que_s2,
    rel_len_pair_s2,
    ewma_weight_s2
);

  `include "bv_defs.vh"
  `include "bv_widths.vh"

  input wire clk;
  input wire rst_n;
  input wire [1:0] pwr_enq_s1_en;
  input wire [1:0] pwr_rel_s1_en;
  input wire [1:0] pwr_enq_s2_en;
  input wire [1:0] pwr_rel_s2_en;
  input wire pwr_batch_s1_en;
  input wire pwr_batch_s2_en;
  input wire [CNT_W-1:0] cfg_shared_size;
  input wire [CNT_W-1:0] cfg_hdrm_size;
  input wire [EWMA_WEIGHT_W-1:0] cfg_ewma_weight;
  input wire [NUM_GPROF*CNT_W-1:0] cfg_gprof_reserve;
  input wire [NUM_GPROF*CNT_W-1:0] cfg_gprof_hdrm_limit;
  input wire [NUM_GPROF*ALPHA_W-1:0] cfg_gprof_alpha;
  input wire [NUM_GPROF-1:0] cfg_gprof_lossless;
  input wire [NUM_QPROF*CNT_W-1:0] cfg_qprof_reserve;
  input wire [NUM_QPROF*ALPHA_W-1:0] cfg_qprof_alpha;
  input wire [NUM_QPROF-1:0] cfg_qprof_ecn_en;
  input wire [NUM_QPROF-1:0] cfg_qprof_ewma_en;
  input wire [NUM_QPROF*CURVE_SEL_W-1:0] cfg_qprof_curve;
  input wire [NUM_GROUPS*PROF_SEL_W-1:0] cfg_gsel;
  input wire [NUM_QUEUES*PROF_SEL_W-1:0] cfg_qsel;
  input wire [1:0] top_enq_valid_s0;
  input wire [2*PORT_W-1:0] top_enq_in_port_s0;
  input wire [2*PRIO_W-1:0] top_enq_prio_s0;
  input wire [2*PORT_W-1:0] top_enq_out_port_s0;
  input wire [2*PRIO_W-1:0] top_enq_queue_s0;
  input wire [2*LEN_W-1:0] top_enq_len_s0;
  input wire [2*TAG_W-1:0] top_enq_tag_s0;
  input wire [1:0] top_rel_valid_s0;
  input wire [1:0] top_rel_ect_s0;
  input wire [2*PORT_W-1:0] top_rel_in_port_s0;
  input wire [2*PRIO_W-1:0] top_rel_prio_s0;
  input wire [2*PORT_W-1:0] top_rel_out_port_s0;
  input wire [2*PRIO_W-1:0] top_rel_queue_s0;
  input wire [2*LEN_W-1:0] top_rel_len_s0;
  input wire [2*TAG_W-1:0] top_rel_tag_s0;
  input wire [CNT_W-1:0] acct_pool_us_s0;
  input wire [CNT_W-1:0] acct_pool_uh_s0;
  input wire [2*CNT_W-1:0] acct_enq_gr_s1;
  input wire [2*CNT_W-1:0] acct_enq_gs_s1;
  input wire [2*CNT_W-1:0] acct_enq_gh_s1;
  input wire [2*CNT_W-1:0] acct_enq_qr_s1;
  input wire [2*CNT_W-1:0] acct_enq_qs_s1;
  input wire [2*CNT_W-1:0] acct_rel_gr_s1;
  input wire [2*CNT_W-1:0] acct_rel_gs_s1;
  input wire [2*CNT_W-1:0] acct_rel_gh_s1;
  input wire [2*CNT_W-1:0] acct_rel_qr_s1;
  input wire [2*CNT_W-1:0] acct_rel_qs_s1;
  input wire [1:0] adm_enq_eff_s3;
  input wire [2*LEN_W-1:0] adm_enq_gs_s3;
  input wire [2*LEN_W-1:0] adm_enq_gh_s3;
  input wire [1:0] adm_rel_eff_s3;
  input wire [2*LEN_W-1:0] adm_rel_gs_s3;
  input wire [2*LEN_W-1:0] adm_rel_gh_s3;
  output wire [2*GIDX_W-1:0] adm_enq_grp_s0;
  output wire [2*QIDX_W-1:0] adm_enq_que_s0;
  output wire [2*GIDX_W-1:0] adm_rel_grp_s0;
  output wire [2*QIDX_W-1:0] adm_rel_que_s0;
  output wire [2*GIDX_W-1:0] enq_grp_s1;
  output wire [2*QIDX_W-1:0] enq_que_s1;
  output wire [2*GIDX_W-1:0] rel_grp_s1;
  output wire [2*QIDX_W-1:0] rel_que_s1;
  output reg [1:0] enq_valid_s1;
  output reg [1:0] rel_valid_s1;
  output reg [1:0] enq_valid_s2;
  output reg [1:0] rel_valid_s2;
  output wire [1:0] enq_malformed_s2;
  output wire [2*LEN_W-1:0] enq_len_s2;
  output wire [2*TAG_W-1:0] enq_tag_s2;
  output wire [2*GIDX_W-1:0] enq_grp_s2;
  output wire [2*QIDX_W-1:0] enq_que_s2;
  output wire [2*PIDX_W-1:0] enq_in_pidx_s2;
  output wire [2*PIDX_W-1:0] enq_out_pidx_s2;
  output wire [1:0] enq_lossless_s2;
  output wire [2*ROOM_W-1:0] enq_room_gr_s2;
  output wire [2*ROOM_W-1:0] enq_room_gs_s2;
  output wire [2*ROOM_W-1:0] enq_room_gh_s2;
  output wire [2*ROOM_W-1:0] enq_room_qr_s2;
  output wire [2*ROOM_W-1:0] enq_room_qs_s2;
  output wire [7:0] enq_grp_match_s2;
  output wire [7:0] enq_que_match_s2;
  output wire [1:0] rel_malformed_s2;
  output wire [2*LEN_W-1:0] rel_len_s2;
  output wire [2*TAG_W-1:0] rel_tag_s2;
  output wire [1:0] rel_ect_s2;
  output wire [2*GIDX_W-1:0] rel_grp_s2;
  output wire [2*QIDX_W-1:0] rel_que_s2;
  output wire [2*PIDX_W-1:0] rel_in_pidx_s2;
  output wire [2*PIDX_W-1:0] rel_out_pidx_s2;
  output wire [1:0] rel_ecn_en_s2;
  output wire [1:0] rel_ewma_en_s2;
  output wire [2*CURVE_SEL_W-1:0] rel_curve_s2;
  output wire [2*ROOM_W-1:0] rel_cnt_gt_s2;
  output wire [2*ROOM_W-1:0] rel_cnt_gh_s2;
  output wire [2*ROOM_W-1:0] rel_cnt_gs_s2;
  output wire [2*ROOM_W-1:0] rel_cnt_qt_s2;
  output wire [2*ROOM_W-1:0] rel_cnt_qs_s2;
  output wire [7:0] rel_grp_match_s2;
  output wire [7:0] rel_que_match_s2;
  output reg [ROOM_W-1:0] pool_room_us_s2;
  output reg [ROOM_W-1:0] pool_room_uh_s2;
  output reg enq_same_grp_s2;
  output reg enq_same_que_s2;
  output reg [PART_W-1:0] enq_len_pair_s2;
  output reg rel_same_grp_s2;
  output reg rel_same_que_s2;
  output reg [PART_W-1:0] rel_len_pair_s2;
  output reg [EWMA_WEIGHT_W-1:0] ewma_weight_s2;

  // rooms and counts are saturated to -128 to 256 before s3. A batch moves one by at most
  // 126 and no outcome depends on a room above 126 or below zero, so 13 bits are exact.
  localparam BASE_W = (CNT_W + 3 > ROOM_W) ? CNT_W + 3 : ROOM_W;
  localparam signed [BASE_W-1:0] ROOM_LOW = -128;
  localparam signed [BASE_W-1:0] ROOM_HIGH = 256;

  function [CNT_W-1:0] thresh;
    input [CNT_W-1:0] free;
    input [ALPHA_W-1:0] alpha;
    reg [CNT_W+2:0] wide;
    begin
      wide = {3'b000, free} << alpha[1:0];
      if (!alpha[2]) begin
        thresh = free >> (3'd4 - {1'b0, alpha[1:0]});
      end else if (wide[CNT_W+2:CNT_W] != 3'b000) begin
        thresh = {CNT_W{1'b1}};
      end else begin
        thresh = wide[CNT_W-1:0];
      end
    end
  endfunction

  function [ROOM_W-1:0] saturate;
    input [BASE_W-1:0] value;
    begin
      if ($signed(value) < ROOM_LOW) begin
        saturate = ROOM_LOW[ROOM_W-1:0];
      end else if ($signed(value) > ROOM_HIGH) begin
        saturate = ROOM_HIGH[ROOM_W-1:0];
      end else begin
        saturate = value[ROOM_W-1:0];
      end
    end
  endfunction

  function [BASE_W-1:0] widen;
    input [CNT_W-1:0] value;
    begin
      widen = {{(BASE_W - CNT_W) {1'b0}}, value};
    end
  endfunction

  function [BASE_W-1:0] widen_len;
    input [LEN_W-1:0] value;
    input enable;
    begin
      widen_len = enable ? {{(BASE_W - LEN_W) {1'b0}}, value} : {BASE_W{1'b0}};
    end
  endfunction

  genvar lane;

  // s1 decode and configuration read
  wire [              1:0] enq_malformed_s0;
  wire [     2*PIDX_W-1:0] enq_in_pidx_s0;
  wire [     2*PIDX_W-1:0] enq_out_pidx_s0;
  wire [              1:0] rel_malformed_s0;
  wire [     2*PIDX_W-1:0] rel_in_pidx_s0;
  wire [     2*PIDX_W-1:0] rel_out_pidx_s0;

  wire [      2*CNT_W-1:0] enq_res_g_s0;
  wire [      2*CNT_W-1:0] enq_hdrm_limit_s0;
  wire [    2*ALPHA_W-1:0] enq_alpha_g_s0;
  wire [              1:0] enq_lossless_s0;
  wire [      2*CNT_W-1:0] enq_res_q_s0;
  wire [    2*ALPHA_W-1:0] enq_alpha_q_s0;
  wire [              1:0] rel_ecn_en_s0;
  wire [              1:0] rel_ewma_en_s0;
  wire [2*CURVE_SEL_W-1:0] rel_curve_s0;

  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_decode
      wire [GIDX_W-1:0] enq_grp = adm_enq_grp_s0[GIDX_W*lane+:GIDX_W];
      wire [QIDX_W-1:0] enq_que = adm_enq_que_s0[QIDX_W*lane+:QIDX_W];
      wire [QIDX_W-1:0] rel_que = adm_rel_que_s0[QIDX_W*lane+:QIDX_W];
      wire [PROF_SEL_W-1:0] enq_gprof = cfg_gsel[PROF_SEL_W*enq_grp+:PROF_SEL_W];
      wire [PROF_SEL_W-1:0] enq_qprof = cfg_qsel[PROF_SEL_W*enq_que+:PROF_SEL_W];
      wire [PROF_SEL_W-1:0] rel_qprof = cfg_qsel[PROF_SEL_W*rel_que+:PROF_SEL_W];

      bv_adm_dec #(
          .NUM_PORTS(NUM_PORTS),
          .NUM_PRIOS(NUM_PRIOS),
          .NUM_CELLS(NUM_CELLS)
      ) u_dec_enq (
          .in_port  (top_enq_in_port_s0[PORT_W*lane+:PORT_W]),
          .prio     (top_enq_prio_s0[PRIO_W*lane+:PRIO_W]),
          .out_port (top_enq_out_port_s0[PORT_W*lane+:PORT_W]),
          .queue    (top_enq_queue_s0[PRIO_W*lane+:PRIO_W]),
          .len      (top_enq_len_s0[LEN_W*lane+:LEN_W]),
          .malformed(enq_malformed_s0[lane]),
          .grp      (adm_enq_grp_s0[GIDX_W*lane+:GIDX_W]),
          .que      (adm_enq_que_s0[QIDX_W*lane+:QIDX_W]),
          .in_pidx  (enq_in_pidx_s0[PIDX_W*lane+:PIDX_W]),
          .out_pidx (enq_out_pidx_s0[PIDX_W*lane+:PIDX_W])
      );

      bv_adm_dec #(
          .NUM_PORTS(NUM_PORTS),
          .NUM_PRIOS(NUM_PRIOS),
          .NUM_CELLS(NUM_CELLS)
      ) u_dec_rel (
          .in_port  (top_rel_in_port_s0[PORT_W*lane+:PORT_W]),
          .prio     (top_rel_prio_s0[PRIO_W*lane+:PRIO_W]),
          .out_port (top_rel_out_port_s0[PORT_W*lane+:PORT_W]),
          .queue    (top_rel_queue_s0[PRIO_W*lane+:PRIO_W]),
          .len      (top_rel_len_s0[LEN_W*lane+:LEN_W]),
          .malformed(rel_malformed_s0[lane]),
          .grp      (adm_rel_grp_s0[GIDX_W*lane+:GIDX_W]),
          .que      (adm_rel_que_s0[QIDX_W*lane+:QIDX_W]),
          .in_pidx  (rel_in_pidx_s0[PIDX_W*lane+:PIDX_W]),
          .out_pidx (rel_out_pidx_s0[PIDX_W*lane+:PIDX_W])
      );

      assign enq_res_g_s0[CNT_W*lane+:CNT_W] = cfg_gprof_reserve[CNT_W*enq_gprof+:CNT_W];
      assign enq_hdrm_limit_s0[CNT_W*lane+:CNT_W] = cfg_gprof_hdrm_limit[CNT_W*enq_gprof+:CNT_W];
      assign enq_alpha_g_s0[ALPHA_W*lane+:ALPHA_W] = cfg_gprof_alpha[ALPHA_W*enq_gprof+:ALPHA_W];
      assign enq_lossless_s0[lane] = cfg_gprof_lossless[enq_gprof];
      assign enq_res_q_s0[CNT_W*lane+:CNT_W] = cfg_qprof_reserve[CNT_W*enq_qprof+:CNT_W];
      assign enq_alpha_q_s0[ALPHA_W*lane+:ALPHA_W] = cfg_qprof_alpha[ALPHA_W*enq_qprof+:ALPHA_W];
      assign rel_ecn_en_s0[lane] = cfg_qprof_ecn_en[rel_qprof];
      assign rel_ewma_en_s0[lane] = cfg_qprof_ewma_en[rel_qprof];
      assign rel_curve_s0[CURVE_SEL_W*lane+:CURVE_SEL_W] =
          cfg_qprof_curve[CURVE_SEL_W*rel_qprof+:CURVE_SEL_W];
    end
  endgenerate

  // pool rooms before the deltas of batch n - 2
  wire [       BASE_W-1:0] pool_us_room_s0 = widen(cfg_shared_size) - widen(acct_pool_us_s0);
  wire [       BASE_W-1:0] pool_uh_room_s0 = widen(cfg_hdrm_size) - widen(acct_pool_uh_s0);

  // s1 registers
  wire [              1:0] enq_malformed_s1;
  wire [      2*LEN_W-1:0] enq_len_s1;
  wire [      2*TAG_W-1:0] enq_tag_s1;
  wire [     2*PIDX_W-1:0] enq_in_pidx_s1;
  wire [     2*PIDX_W-1:0] enq_out_pidx_s1;
  wire [      2*CNT_W-1:0] enq_res_g_s1;
  wire [      2*CNT_W-1:0] enq_hdrm_limit_s1;
  wire [    2*ALPHA_W-1:0] enq_alpha_g_s1;
  wire [              1:0] enq_lossless_s1;
  wire [      2*CNT_W-1:0] enq_res_q_s1;
  wire [    2*ALPHA_W-1:0] enq_alpha_q_s1;
  wire [              1:0] rel_malformed_s1;
  wire [      2*LEN_W-1:0] rel_len_s1;
  wire [      2*TAG_W-1:0] rel_tag_s1;
  wire [              1:0] rel_ect_s1;
  wire [     2*PIDX_W-1:0] rel_in_pidx_s1;
  wire [     2*PIDX_W-1:0] rel_out_pidx_s1;
  wire [              1:0] rel_ecn_en_s1;
  wire [              1:0] rel_ewma_en_s1;
  wire [2*CURVE_SEL_W-1:0] rel_curve_s1;
  reg  [       BASE_W-1:0] pool_us_room_s1;
  reg  [       BASE_W-1:0] pool_uh_room_s1;
  reg  [EWMA_WEIGHT_W-1:0] ewma_weight_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enq_valid_s1 <= 2'b00;
      rel_valid_s1 <= 2'b00;
    end else begin
      enq_valid_s1 <= top_enq_valid_s0;
      rel_valid_s1 <= top_rel_valid_s0;
    end
  end

  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_enq1
      wire gclk;
      reg malformed_s1;
      reg [LEN_W-1:0] len_s1;
      reg [TAG_W-1:0] tag_s1;
      reg [GIDX_W-1:0] grp_s1;
      reg [QIDX_W-1:0] que_s1;
      reg [PIDX_W-1:0] in_pidx_s1;
      reg [PIDX_W-1:0] out_pidx_s1;
      reg [CNT_W-1:0] res_g_s1;
      reg [CNT_W-1:0] hdrm_limit_s1;
      reg [ALPHA_W-1:0] alpha_g_s1;
      reg lossless_s1;
      reg [CNT_W-1:0] res_q_s1;
      reg [ALPHA_W-1:0] alpha_q_s1;

      bv_clk_gate u_gate (
          .clk(clk),
          .en(pwr_enq_s1_en[lane]),
          .test_en(1'b0),
          .gclk(gclk)
      );

      always @(posedge gclk) begin
        if (top_enq_valid_s0[lane]) begin
          malformed_s1 <= enq_malformed_s0[lane];
          len_s1 <= top_enq_len_s0[LEN_W*lane+:LEN_W];
          tag_s1 <= top_enq_tag_s0[TAG_W*lane+:TAG_W];
          grp_s1 <= adm_enq_grp_s0[GIDX_W*lane+:GIDX_W];
          que_s1 <= adm_enq_que_s0[QIDX_W*lane+:QIDX_W];
          in_pidx_s1 <= enq_in_pidx_s0[PIDX_W*lane+:PIDX_W];
          out_pidx_s1 <= enq_out_pidx_s0[PIDX_W*lane+:PIDX_W];
          res_g_s1 <= enq_res_g_s0[CNT_W*lane+:CNT_W];
          hdrm_limit_s1 <= enq_hdrm_limit_s0[CNT_W*lane+:CNT_W];
          alpha_g_s1 <= enq_alpha_g_s0[ALPHA_W*lane+:ALPHA_W];
          lossless_s1 <= enq_lossless_s0[lane];
          res_q_s1 <= enq_res_q_s0[CNT_W*lane+:CNT_W];
          alpha_q_s1 <= enq_alpha_q_s0[ALPHA_W*lane+:ALPHA_W];
        end
      end

      assign enq_malformed_s1[lane] = malformed_s1;
      assign enq_len_s1[LEN_W*lane+:LEN_W] = len_s1;
      assign enq_tag_s1[TAG_W*lane+:TAG_W] = tag_s1;
      assign enq_grp_s1[GIDX_W*lane+:GIDX_W] = grp_s1;
      assign enq_que_s1[QIDX_W*lane+:QIDX_W] = que_s1;
      assign enq_in_pidx_s1[PIDX_W*lane+:PIDX_W] = in_pidx_s1;
      assign enq_out_pidx_s1[PIDX_W*lane+:PIDX_W] = out_pidx_s1;
      assign enq_res_g_s1[CNT_W*lane+:CNT_W] = res_g_s1;
      assign enq_hdrm_limit_s1[CNT_W*lane+:CNT_W] = hdrm_limit_s1;
      assign enq_alpha_g_s1[ALPHA_W*lane+:ALPHA_W] = alpha_g_s1;
      assign enq_lossless_s1[lane] = lossless_s1;
      assign enq_res_q_s1[CNT_W*lane+:CNT_W] = res_q_s1;
      assign enq_alpha_q_s1[ALPHA_W*lane+:ALPHA_W] = alpha_q_s1;
    end

    for (lane = 0; lane < 2; lane = lane + 1) begin : g_rel1
      wire gclk;
      reg malformed_s1;
      reg [LEN_W-1:0] len_s1;
      reg [TAG_W-1:0] tag_s1;
      reg ect_s1;
      reg [GIDX_W-1:0] grp_s1;
      reg [QIDX_W-1:0] que_s1;
      reg [PIDX_W-1:0] in_pidx_s1;
      reg [PIDX_W-1:0] out_pidx_s1;
      reg ecn_en_s1;
      reg ewma_en_s1;
      reg [CURVE_SEL_W-1:0] curve_s1;

      bv_clk_gate u_gate (
          .clk(clk),
          .en(pwr_rel_s1_en[lane]),
          .test_en(1'b0),
          .gclk(gclk)
      );

      always @(posedge gclk) begin
        if (top_rel_valid_s0[lane]) begin
          malformed_s1 <= rel_malformed_s0[lane];
          len_s1 <= top_rel_len_s0[LEN_W*lane+:LEN_W];
          tag_s1 <= top_rel_tag_s0[TAG_W*lane+:TAG_W];
          ect_s1 <= top_rel_ect_s0[lane];
          grp_s1 <= adm_rel_grp_s0[GIDX_W*lane+:GIDX_W];
          que_s1 <= adm_rel_que_s0[QIDX_W*lane+:QIDX_W];
          in_pidx_s1 <= rel_in_pidx_s0[PIDX_W*lane+:PIDX_W];
          out_pidx_s1 <= rel_out_pidx_s0[PIDX_W*lane+:PIDX_W];
          ecn_en_s1 <= rel_ecn_en_s0[lane];
          ewma_en_s1 <= rel_ewma_en_s0[lane];
          curve_s1 <= rel_curve_s0[CURVE_SEL_W*lane+:CURVE_SEL_W];
        end
      end

      assign rel_malformed_s1[lane] = malformed_s1;
      assign rel_len_s1[LEN_W*lane+:LEN_W] = len_s1;
      assign rel_tag_s1[TAG_W*lane+:TAG_W] = tag_s1;
      assign rel_ect_s1[lane] = ect_s1;
      assign rel_grp_s1[GIDX_W*lane+:GIDX_W] = grp_s1;
      assign rel_que_s1[QIDX_W*lane+:QIDX_W] = que_s1;
      assign rel_in_pidx_s1[PIDX_W*lane+:PIDX_W] = in_pidx_s1;
      assign rel_out_pidx_s1[PIDX_W*lane+:PIDX_W] = out_pidx_s1;
      assign rel_ecn_en_s1[lane] = ecn_en_s1;
      assign rel_ewma_en_s1[lane] = ewma_en_s1;
      assign rel_curve_s1[CURVE_SEL_W*lane+:CURVE_SEL_W] = curve_s1;
    end
  endgenerate

  // pool rooms and ewma weight of the batch
  wire s1_batch_gclk;

  bv_clk_gate u_s1_batch_gate (
      .clk(clk),
      .en(pwr_batch_s1_en),
      .test_en(1'b0),
      .gclk(s1_batch_gclk)
  );

  always @(posedge s1_batch_gclk) begin
    if (top_enq_valid_s0 != 2'b00) begin
      pool_us_room_s1 <= pool_us_room_s0;
      pool_uh_room_s1 <= pool_uh_room_s0;
    end
  end

  always @(posedge s1_batch_gclk) begin
    if (top_rel_valid_s0 != 2'b00) begin
      ewma_weight_s1 <= cfg_ewma_weight;
    end
  end

  // s2 thresholds, rooms and counts
  wire [BASE_W-1:0] pool_us_delta = widen_len(
      adm_enq_gs_s3[0+:LEN_W], adm_enq_eff_s3[0]
  ) + widen_len(
      adm_enq_gs_s3[LEN_W+:LEN_W], adm_enq_eff_s3[1]
  ) - widen_len(
      adm_rel_gs_s3[0+:LEN_W], adm_rel_eff_s3[0]
  ) - widen_len(
      adm_rel_gs_s3[LEN_W+:LEN_W], adm_rel_eff_s3[1]
  );
  wire [BASE_W-1:0] pool_uh_delta = widen_len(
      adm_enq_gh_s3[0+:LEN_W], adm_enq_eff_s3[0]
  ) + widen_len(
      adm_enq_gh_s3[LEN_W+:LEN_W], adm_enq_eff_s3[1]
  ) - widen_len(
      adm_rel_gh_s3[0+:LEN_W], adm_rel_eff_s3[0]
  ) - widen_len(
      adm_rel_gh_s3[LEN_W+:LEN_W], adm_rel_eff_s3[1]
  );

  wire [BASE_W-1:0] pool_us_room_s1_fwd = pool_us_room_s1 - pool_us_delta;
  wire [BASE_W-1:0] pool_uh_room_s1_fwd = pool_uh_room_s1 - pool_uh_delta;

  // free pool for the thresholds, use up to batch n - 2
  wire [ CNT_W-1:0] free_s1 = pool_us_room_s1_fwd[BASE_W-1] ? {CNT_W{1'b0}} :
      pool_us_room_s1_fwd[CNT_W-1:0];

  wire [2*ROOM_W-1:0] enq_room_gr_s1;
  wire [2*ROOM_W-1:0] enq_room_gs_s1;
  wire [2*ROOM_W-1:0] enq_room_gh_s1;
  wire [2*ROOM_W-1:0] enq_room_qr_s1;
  wire [2*ROOM_W-1:0] enq_room_qs_s1;
  wire [2*ROOM_W-1:0] rel_cnt_gt_s1;
  wire [2*ROOM_W-1:0] rel_cnt_gh_s1;
  wire [2*ROOM_W-1:0] rel_cnt_gs_s1;
  wire [2*ROOM_W-1:0] rel_cnt_qt_s1;
  wire [2*ROOM_W-1:0] rel_cnt_qs_s1;

  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_rooms
      wire [CNT_W-1:0] thresh_g = thresh(free_s1, enq_alpha_g_s1[ALPHA_W*lane+:ALPHA_W]);
      wire [CNT_W-1:0] thresh_q = thresh(free_s1, enq_alpha_q_s1[ALPHA_W*lane+:ALPHA_W]);
      wire [CNT_W-1:0] rel_gr = acct_rel_gr_s1[CNT_W*lane+:CNT_W];
      wire [CNT_W-1:0] rel_gs = acct_rel_gs_s1[CNT_W*lane+:CNT_W];
      wire [CNT_W-1:0] rel_gh = acct_rel_gh_s1[CNT_W*lane+:CNT_W];
      wire [CNT_W-1:0] rel_qr = acct_rel_qr_s1[CNT_W*lane+:CNT_W];
      wire [CNT_W-1:0] rel_qs = acct_rel_qs_s1[CNT_W*lane+:CNT_W];

      assign enq_room_gr_s1[ROOM_W*lane+:ROOM_W] = saturate(
          widen(enq_res_g_s1[CNT_W*lane+:CNT_W]) - widen(acct_enq_gr_s1[CNT_W*lane+:CNT_W])
      );
      assign enq_room_gs_s1[ROOM_W*lane+:ROOM_W] = saturate(
          widen(thresh_g) - widen(acct_enq_gs_s1[CNT_W*lane+:CNT_W])
      );
      assign enq_room_gh_s1[ROOM_W*lane+:ROOM_W] = saturate(
          widen(enq_hdrm_limit_s1[CNT_W*lane+:CNT_W]) - widen(acct_enq_gh_s1[CNT_W*lane+:CNT_W])
      );
      assign enq_room_qr_s1[ROOM_W*lane+:ROOM_W] = saturate(
          widen(enq_res_q_s1[CNT_W*lane+:CNT_W]) - widen(acct_enq_qr_s1[CNT_W*lane+:CNT_W])
      );
      assign enq_room_qs_s1[ROOM_W*lane+:ROOM_W] = saturate(
          widen(thresh_q) - widen(acct_enq_qs_s1[CNT_W*lane+:CNT_W])
      );

      assign rel_cnt_gt_s1[ROOM_W*lane+:ROOM_W] = saturate(
          widen(rel_gr) + widen(rel_gs) + widen(rel_gh)
      );
      assign rel_cnt_gh_s1[ROOM_W*lane+:ROOM_W] = saturate(widen(rel_gh));
      assign rel_cnt_gs_s1[ROOM_W*lane+:ROOM_W] = saturate(widen(rel_gs));
      assign rel_cnt_qt_s1[ROOM_W*lane+:ROOM_W] = saturate(widen(rel_qr) + widen(rel_qs));
      assign rel_cnt_qs_s1[ROOM_W*lane+:ROOM_W] = saturate(widen(rel_qs));
    end
  endgenerate

  // masks against batch n - 1, which sits in s2, ordered {rel1, rel0, enq1, enq0}
  wire [4*GIDX_W-1:0] prev_grp_s2;
  wire [4*QIDX_W-1:0] prev_que_s2;
  wire [         7:0] enq_grp_match_s1;
  wire [         7:0] enq_que_match_s1;
  wire [         7:0] rel_grp_match_s1;
  wire [         7:0] rel_que_match_s1;

  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_match
      genvar prev;

      for (prev = 0; prev < 4; prev = prev + 1) begin : g_prev
        assign enq_grp_match_s1[4*lane+prev] =
            enq_grp_s1[GIDX_W*lane+:GIDX_W] == prev_grp_s2[GIDX_W*prev+:GIDX_W];
        assign enq_que_match_s1[4*lane+prev] =
            enq_que_s1[QIDX_W*lane+:QIDX_W] == prev_que_s2[QIDX_W*prev+:QIDX_W];
        assign rel_grp_match_s1[4*lane+prev] =
            rel_grp_s1[GIDX_W*lane+:GIDX_W] == prev_grp_s2[GIDX_W*prev+:GIDX_W];
        assign rel_que_match_s1[4*lane+prev] =
            rel_que_s1[QIDX_W*lane+:QIDX_W] == prev_que_s2[QIDX_W*prev+:QIDX_W];
      end
    end
  endgenerate

  wire enq_same_grp_s1 = enq_grp_s1[0+:GIDX_W] == enq_grp_s1[GIDX_W+:GIDX_W];
  wire enq_same_que_s1 = enq_que_s1[0+:QIDX_W] == enq_que_s1[QIDX_W+:QIDX_W];
  wire rel_same_grp_s1 = rel_grp_s1[0+:GIDX_W] == rel_grp_s1[GIDX_W+:GIDX_W];
  wire rel_same_que_s1 = rel_que_s1[0+:QIDX_W] == rel_que_s1[QIDX_W+:QIDX_W];

  wire [PART_W-1:0] enq_len_pair_s1 = {1'b0, enq_len_s1[0+:LEN_W]} +
      {1'b0, enq_len_s1[LEN_W+:LEN_W]};
  wire [PART_W-1:0] rel_len_pair_s1 = {1'b0, rel_len_s1[0+:LEN_W]} +
      {1'b0, rel_len_s1[LEN_W+:LEN_W]};

  // s2 registers

  assign prev_grp_s2 = {rel_grp_s2, enq_grp_s2};
  assign prev_que_s2 = {rel_que_s2, enq_que_s2};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enq_valid_s2 <= 2'b00;
      rel_valid_s2 <= 2'b00;
    end else begin
      enq_valid_s2 <= enq_valid_s1;
      rel_valid_s2 <= rel_valid_s1;
    end
  end

  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_enq2
      wire gclk;
      reg malformed_s2;
      reg [LEN_W-1:0] len_s2;
      reg [TAG_W-1:0] tag_s2;
      reg [GIDX_W-1:0] grp_s2;
      reg [QIDX_W-1:0] que_s2;
      reg [PIDX_W-1:0] in_pidx_s2;
      reg [PIDX_W-1:0] out_pidx_s2;
      reg lossless_s2;
      reg [ROOM_W-1:0] room_gr_s2;
      reg [ROOM_W-1:0] room_gs_s2;
      reg [ROOM_W-1:0] room_gh_s2;
      reg [ROOM_W-1:0] room_qr_s2;
      reg [ROOM_W-1:0] room_qs_s2;
      reg [3:0] grp_match_s2;
      reg [3:0] que_match_s2;

      bv_clk_gate u_gate (
          .clk(clk),
          .en(pwr_enq_s2_en[lane]),
          .test_en(1'b0),
          .gclk(gclk)
      );

      always @(posedge gclk) begin
        if (enq_valid_s1[lane]) begin
          malformed_s2 <= enq_malformed_s1[lane];
          len_s2 <= enq_len_s1[LEN_W*lane+:LEN_W];
          tag_s2 <= enq_tag_s1[TAG_W*lane+:TAG_W];
          grp_s2 <= enq_grp_s1[GIDX_W*lane+:GIDX_W];
          que_s2 <= enq_que_s1[QIDX_W*lane+:QIDX_W];
          in_pidx_s2 <= enq_in_pidx_s1[PIDX_W*lane+:PIDX_W];
          out_pidx_s2 <= enq_out_pidx_s1[PIDX_W*lane+:PIDX_W];
          lossless_s2 <= enq_lossless_s1[lane];
          room_gr_s2 <= enq_room_gr_s1[ROOM_W*lane+:ROOM_W];
          room_gs_s2 <= enq_room_gs_s1[ROOM_W*lane+:ROOM_W];
          room_gh_s2 <= enq_room_gh_s1[ROOM_W*lane+:ROOM_W];
          room_qr_s2 <= enq_room_qr_s1[ROOM_W*lane+:ROOM_W];
          room_qs_s2 <= enq_room_qs_s1[ROOM_W*lane+:ROOM_W];
          grp_match_s2 <= enq_grp_match_s1[4*lane+:4];
          que_match_s2 <= enq_que_match_s1[4*lane+:4];
        end
      end

      assign enq_malformed_s2[lane] = malformed_s2;
      assign enq_len_s2[LEN_W*lane+:LEN_W] = len_s2;
      assign enq_tag_s2[TAG_W*lane+:TAG_W] = tag_s2;
      assign enq_grp_s2[GIDX_W*lane+:GIDX_W] = grp_s2;
      assign enq_que_s2[QIDX_W*lane+:QIDX_W] = que_s2;
      assign enq_in_pidx_s2[PIDX_W*lane+:PIDX_W] = in_pidx_s2;
      assign enq_out_pidx_s2[PIDX_W*lane+:PIDX_W] = out_pidx_s2;
      assign enq_lossless_s2[lane] = lossless_s2;
      assign enq_room_gr_s2[ROOM_W*lane+:ROOM_W] = room_gr_s2;
      assign enq_room_gs_s2[ROOM_W*lane+:ROOM_W] = room_gs_s2;
      assign enq_room_gh_s2[ROOM_W*lane+:ROOM_W] = room_gh_s2;
      assign enq_room_qr_s2[ROOM_W*lane+:ROOM_W] = room_qr_s2;
      assign enq_room_qs_s2[ROOM_W*lane+:ROOM_W] = room_qs_s2;
      assign enq_grp_match_s2[4*lane+:4] = grp_match_s2;
      assign enq_que_match_s2[4*lane+:4] = que_match_s2;
    end

    for (lane = 0; lane < 2; lane = lane + 1) begin : g_rel2
      wire gclk;
      reg malformed_s2;
      reg [LEN_W-1:0] len_s2;
      reg [TAG_W-1:0] tag_s2;
      reg ect_s2;
      reg [GIDX_W-1:0] grp_s2;
      reg [QIDX_W-1:0] que_s2;
      reg [PIDX_W-1:0] in_pidx_s2;
      reg [PIDX_W-1:0] out_pidx_s2;
      reg ecn_en_s2;
      reg ewma_en_s2;
      reg [CURVE_SEL_W-1:0] curve_s2;
      reg [ROOM_W-1:0] cnt_gt_s2;
      reg [ROOM_W-1:0] cnt_gh_s2;
      reg [ROOM_W-1:0] cnt_gs_s2;
      reg [ROOM_W-1:0] cnt_qt_s2;
      reg [ROOM_W-1:0] cnt_qs_s2;
      reg [3:0] grp_match_s2;
      reg [3:0] que_match_s2;

      bv_clk_gate u_gate (
          .clk(clk),
          .en(pwr_rel_s2_en[lane]),
          .test_en(1'b0),
          .gclk(gclk)
      );

      always @(posedge gclk) begin
        if (rel_valid_s1[lane]) begin
          malformed_s2 <= rel_malformed_s1[lane];
          len_s2 <= rel_len_s1[LEN_W*lane+:LEN_W];
          tag_s2 <= rel_tag_s1[TAG_W*lane+:TAG_W];
          ect_s2 <= rel_ect_s1[lane];
          grp_s2 <= rel_grp_s1[GIDX_W*lane+:GIDX_W];
          que_s2 <= rel_que_s1[QIDX_W*lane+:QIDX_W];
          in_pidx_s2 <= rel_in_pidx_s1[PIDX_W*lane+:PIDX_W];
          out_pidx_s2 <= rel_out_pidx_s1[PIDX_W*lane+:PIDX_W];
          ecn_en_s2 <= rel_ecn_en_s1[lane];
          ewma_en_s2 <= rel_ewma_en_s1[lane];
          curve_s2 <= rel_curve_s1[CURVE_SEL_W*lane+:CURVE_SEL_W];
          cnt_gt_s2 <= rel_cnt_gt_s1[ROOM_W*lane+:ROOM_W];
          cnt_gh_s2 <= rel_cnt_gh_s1[ROOM_W*lane+:ROOM_W];
          cnt_gs_s2 <= rel_cnt_gs_s1[ROOM_W*lane+:ROOM_W];
          cnt_qt_s2 <= rel_cnt_qt_s1[ROOM_W*lane+:ROOM_W];
          cnt_qs_s2 <= rel_cnt_qs_s1[ROOM_W*lane+:ROOM_W];
          grp_match_s2 <= rel_grp_match_s1[4*lane+:4];
          que_match_s2 <= rel_que_match_s1[4*lane+:4];
        end
      end

      assign rel_malformed_s2[lane] = malformed_s2;
      assign rel_len_s2[LEN_W*lane+:LEN_W] = len_s2;
      assign rel_tag_s2[TAG_W*lane+:TAG_W] = tag_s2;
      assign rel_ect_s2[lane] = ect_s2;
      assign rel_grp_s2[GIDX_W*lane+:GIDX_W] = grp_s2;
      assign rel_que_s2[QIDX_W*lane+:QIDX_W] = que_s2;
      assign rel_in_pidx_s2[PIDX_W*lane+:PIDX_W] = in_pidx_s2;
      assign rel_out_pidx_s2[PIDX_W*lane+:PIDX_W] = out_pidx_s2;
      assign rel_ecn_en_s2[lane] = ecn_en_s2;
      assign rel_ewma_en_s2[lane] = ewma_en_s2;
      assign rel_curve_s2[CURVE_SEL_W*lane+:CURVE_SEL_W] = curve_s2;
      assign rel_cnt_gt_s2[ROOM_W*lane+:ROOM_W] = cnt_gt_s2;
      assign rel_cnt_gh_s2[ROOM_W*lane+:ROOM_W] = cnt_gh_s2;
      assign rel_cnt_gs_s2[ROOM_W*lane+:ROOM_W] = cnt_gs_s2;
      assign rel_cnt_qt_s2[ROOM_W*lane+:ROOM_W] = cnt_qt_s2;
      assign rel_cnt_qs_s2[ROOM_W*lane+:ROOM_W] = cnt_qs_s2;
      assign rel_grp_match_s2[4*lane+:4] = grp_match_s2;
      assign rel_que_match_s2[4*lane+:4] = que_match_s2;
    end
  endgenerate

  // pool rooms, pair terms and ewma weight of the batch
  wire s2_batch_gclk;

  bv_clk_gate u_s2_batch_gate (
      .clk(clk),
      .en(pwr_batch_s2_en),
      .test_en(1'b0),
      .gclk(s2_batch_gclk)
  );

  always @(posedge s2_batch_gclk) begin
    if (enq_valid_s1 != 2'b00) begin
      pool_room_us_s2 <= saturate(pool_us_room_s1_fwd);
      pool_room_uh_s2 <= saturate(pool_uh_room_s1_fwd);
      enq_same_grp_s2 <= enq_same_grp_s1;
      enq_same_que_s2 <= enq_same_que_s1;
      enq_len_pair_s2 <= enq_len_pair_s1;
    end
  end

  always @(posedge s2_batch_gclk) begin
    if (rel_valid_s1 != 2'b00) begin
      rel_same_grp_s2 <= rel_same_grp_s1;
      rel_same_que_s2 <= rel_same_que_s1;
      rel_len_pair_s2 <= rel_len_pair_s1;
      ewma_weight_s2  <= ewma_weight_s1;
    end
  end

endmodule
