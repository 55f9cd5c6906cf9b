module bv_adm #(
    parameter NUM_PORTS = 4,
    parameter NUM_PRIOS = 8,
    parameter NUM_CELLS = 16384
) (
    clk,
    rst_n,
    pwr_enq_s1_en,
    pwr_rel_s1_en,
    pwr_enq_s2_en,
    pwr_rel_s2_en,
    pwr_enq_s3_en,
    pwr_rel_s3_en,
    pwr_batch_s1_en,
    pwr_batch_s2_en,
    pwr_batch_s3_en,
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
    adm_enq_grp_s0,
    adm_enq_que_s0,
    adm_rel_grp_s0,
    adm_rel_que_s0,
    adm_enq_grp_s1,
    adm_enq_que_s1,
    adm_rel_grp_s1,
    adm_rel_que_s1,
    adm_enq_valid_s1,
    adm_rel_valid_s1,
    adm_enq_valid_s2,
    adm_enq_que_s2,
    adm_rel_que_s2,
    adm_enq_len_s2,
    adm_rel_len_s2,
    adm_rel_valid_s2,
    adm_enq_eff_s2,
    adm_rel_eff_s2,
    adm_enq_eff_s3,
    adm_enq_grp_s3,
    adm_enq_que_s3,
    adm_enq_in_port_s3,
    adm_enq_out_port_s3,
    adm_enq_len_s3,
    adm_enq_gr_s3,
    adm_enq_gs_s3,
    adm_enq_gh_s3,
    adm_enq_qr_s3,
    adm_enq_qs_s3,
    adm_rel_eff_s3,
    adm_rel_grp_s3,
    adm_rel_que_s3,
    adm_rel_in_port_s3,
    adm_rel_out_port_s3,
    adm_rel_len_s3,
    adm_rel_gr_s3,
    adm_rel_gs_s3,
    adm_rel_gh_s3,
    adm_rel_qr_s3,
    adm_rel_qs_s3,
    adm_vrd_valid_s3,
    adm_vrd_admit_s3,
    adm_vrd_reason_s3,
    adm_vrd_tag_s3,
    adm_rel_valid_s3,
    adm_rel_ect_s3,
    adm_rel_ecn_en_s3,
    adm_rel_ewma_en_s3,
    adm_rel_error_s3,
    adm_rel_queue_s3,
    adm_rel_curve_s3,
    adm_rel_tag_s3,
    adm_ewma_weight_s3,
    adm_drop_valid_s3,
    adm_hovf_valid_s3,
    adm_drop_queue_s3,
    adm_hovf_group_s3,
    adm_relerr_valid_s3,
    adm_malformed_s3
);

  `include "bv_defs.vh"
  `include "bv_widths.vh"

  input wire clk;
  input wire rst_n;
  // clock enables
  input wire [1:0] pwr_enq_s1_en;
  input wire [1:0] pwr_rel_s1_en;
  input wire [1:0] pwr_enq_s2_en;
  input wire [1:0] pwr_rel_s2_en;
  input wire [1:0] pwr_enq_s3_en;
  input wire [1:0] pwr_rel_s3_en;
  input wire pwr_batch_s1_en;
  input wire pwr_batch_s2_en;
  input wire pwr_batch_s3_en;
  // active configuration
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
  // s0 registers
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
  // counter values from the bank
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
  // indices and lanes for the bank
  output wire [2*GIDX_W-1:0] adm_enq_grp_s0;
  output wire [2*QIDX_W-1:0] adm_enq_que_s0;
  output wire [2*GIDX_W-1:0] adm_rel_grp_s0;
  output wire [2*QIDX_W-1:0] adm_rel_que_s0;
  output wire [2*GIDX_W-1:0] adm_enq_grp_s1;
  output wire [2*QIDX_W-1:0] adm_enq_que_s1;
  output wire [2*GIDX_W-1:0] adm_rel_grp_s1;
  output wire [2*QIDX_W-1:0] adm_rel_que_s1;
  output wire [1:0] adm_enq_valid_s1;
  output wire [1:0] adm_rel_valid_s1;
  output wire [1:0] adm_enq_valid_s2;
  output wire [2*QIDX_W-1:0] adm_enq_que_s2;
  output wire [2*QIDX_W-1:0] adm_rel_que_s2;
  output wire [2*LEN_W-1:0] adm_enq_len_s2;
  output wire [2*LEN_W-1:0] adm_rel_len_s2;
  output wire [1:0] adm_rel_valid_s2;
  output wire [1:0] adm_enq_eff_s2;
  output wire [1:0] adm_rel_eff_s2;
  // deltas of the batch in s3
  output reg [1:0] adm_enq_eff_s3;
  output wire [2*GIDX_W-1:0] adm_enq_grp_s3;
  output wire [2*QIDX_W-1:0] adm_enq_que_s3;
  output wire [2*PIDX_W-1:0] adm_enq_in_port_s3;
  output wire [2*PIDX_W-1:0] adm_enq_out_port_s3;
  output wire [2*LEN_W-1:0] adm_enq_len_s3;
  output wire [2*LEN_W-1:0] adm_enq_gr_s3;
  output wire [2*LEN_W-1:0] adm_enq_gs_s3;
  output wire [2*LEN_W-1:0] adm_enq_gh_s3;
  output wire [2*LEN_W-1:0] adm_enq_qr_s3;
  output wire [2*LEN_W-1:0] adm_enq_qs_s3;
  output reg [1:0] adm_rel_eff_s3;
  output wire [2*GIDX_W-1:0] adm_rel_grp_s3;
  output wire [2*QIDX_W-1:0] adm_rel_que_s3;
  output wire [2*PIDX_W-1:0] adm_rel_in_port_s3;
  output wire [2*PIDX_W-1:0] adm_rel_out_port_s3;
  output wire [2*LEN_W-1:0] adm_rel_len_s3;
  output wire [2*LEN_W-1:0] adm_rel_gr_s3;
  output wire [2*LEN_W-1:0] adm_rel_gs_s3;
  output wire [2*LEN_W-1:0] adm_rel_gh_s3;
  output wire [2*LEN_W-1:0] adm_rel_qr_s3;
  output wire [2*LEN_W-1:0] adm_rel_qs_s3;
  // verdicts, responses and events
  output reg [1:0] adm_vrd_valid_s3;
  output reg [1:0] adm_vrd_admit_s3;
  output wire [2*REASON_W-1:0] adm_vrd_reason_s3;
  output wire [2*TAG_W-1:0] adm_vrd_tag_s3;
  output reg [1:0] adm_rel_valid_s3;
  output wire [1:0] adm_rel_ect_s3;
  output wire [1:0] adm_rel_ecn_en_s3;
  output wire [1:0] adm_rel_ewma_en_s3;
  output wire [2*RERR_W-1:0] adm_rel_error_s3;
  output wire [2*QIDX_W-1:0] adm_rel_queue_s3;
  output wire [2*CURVE_SEL_W-1:0] adm_rel_curve_s3;
  output wire [2*TAG_W-1:0] adm_rel_tag_s3;
  output reg [EWMA_WEIGHT_W-1:0] adm_ewma_weight_s3;
  output reg [1:0] adm_drop_valid_s3;
  output reg [1:0] adm_hovf_valid_s3;
  output wire [2*QIDX_W-1:0] adm_drop_queue_s3;
  output wire [2*GIDX_W-1:0] adm_hovf_group_s3;
  output reg [1:0] adm_relerr_valid_s3;
  output reg [3:0] adm_malformed_s3;

  // rooms and counts arrive saturated to 13 bits from bv_adm_operands
  localparam ROOM_W = 13;
  localparam PART_W = LEN_W + 1;

  genvar lane;

  // s1 and s2
  wire [     2*GIDX_W-1:0] enq_grp_s1;
  wire [     2*QIDX_W-1:0] enq_que_s1;
  wire [     2*GIDX_W-1:0] rel_grp_s1;
  wire [     2*QIDX_W-1:0] rel_que_s1;
  wire [              1:0] enq_valid_s1;
  wire [              1:0] rel_valid_s1;
  wire [              1:0] enq_valid_s2;
  wire [              1:0] rel_valid_s2;
  wire [              1:0] enq_malformed_s2;
  wire [      2*LEN_W-1:0] enq_len_s2;
  wire [      2*TAG_W-1:0] enq_tag_s2;
  wire [     2*GIDX_W-1:0] enq_grp_s2;
  wire [     2*QIDX_W-1:0] enq_que_s2;
  wire [     2*PIDX_W-1:0] enq_in_pidx_s2;
  wire [     2*PIDX_W-1:0] enq_out_pidx_s2;
  wire [              1:0] enq_lossless_s2;
  wire [     2*ROOM_W-1:0] enq_room_gr_s2;
  wire [     2*ROOM_W-1:0] enq_room_gs_s2;
  wire [     2*ROOM_W-1:0] enq_room_gh_s2;
  wire [     2*ROOM_W-1:0] enq_room_qr_s2;
  wire [     2*ROOM_W-1:0] enq_room_qs_s2;
  wire [              7:0] enq_grp_match_s2;
  wire [              7:0] enq_que_match_s2;
  wire [              1:0] rel_malformed_s2;
  wire [      2*LEN_W-1:0] rel_len_s2;
  wire [      2*TAG_W-1:0] rel_tag_s2;
  wire [              1:0] rel_ect_s2;
  wire [     2*GIDX_W-1:0] rel_grp_s2;
  wire [     2*QIDX_W-1:0] rel_que_s2;
  wire [     2*PIDX_W-1:0] rel_in_pidx_s2;
  wire [     2*PIDX_W-1:0] rel_out_pidx_s2;
  wire [              1:0] rel_ecn_en_s2;
  wire [              1:0] rel_ewma_en_s2;
  wire [2*CURVE_SEL_W-1:0] rel_curve_s2;
  wire [     2*ROOM_W-1:0] rel_cnt_gt_s2;
  wire [     2*ROOM_W-1:0] rel_cnt_gh_s2;
  wire [     2*ROOM_W-1:0] rel_cnt_gs_s2;
  wire [     2*ROOM_W-1:0] rel_cnt_qt_s2;
  wire [     2*ROOM_W-1:0] rel_cnt_qs_s2;
  wire [              7:0] rel_grp_match_s2;
  wire [              7:0] rel_que_match_s2;
  wire [       ROOM_W-1:0] pool_room_us_s2;
  wire [       ROOM_W-1:0] pool_room_uh_s2;
  wire                     enq_same_grp_s2;
  wire                     enq_same_que_s2;
  wire [       PART_W-1:0] enq_len_pair_s2;
  wire                     rel_same_grp_s2;
  wire                     rel_same_que_s2;
  wire [       PART_W-1:0] rel_len_pair_s2;
  wire [EWMA_WEIGHT_W-1:0] ewma_weight_s2;

  bv_adm_operands #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PRIOS(NUM_PRIOS),
      .NUM_CELLS(NUM_CELLS),
      .ROOM_W   (ROOM_W),
      .PART_W   (PART_W)
  ) u_operands (
      .clk(clk),
      .rst_n(rst_n),
      .pwr_enq_s1_en(pwr_enq_s1_en),
      .pwr_rel_s1_en(pwr_rel_s1_en),
      .pwr_enq_s2_en(pwr_enq_s2_en),
      .pwr_rel_s2_en(pwr_rel_s2_en),
      .pwr_batch_s1_en(pwr_batch_s1_en),
      .pwr_batch_s2_en(pwr_batch_s2_en),
      .cfg_shared_size(cfg_shared_size),
      .cfg_hdrm_size(cfg_hdrm_size),
      .cfg_ewma_weight(cfg_ewma_weight),
      .cfg_gprof_reserve(cfg_gprof_reserve),
      .cfg_gprof_hdrm_limit(cfg_gprof_hdrm_limit),
      .cfg_gprof_alpha(cfg_gprof_alpha),
      .cfg_gprof_lossless(cfg_gprof_lossless),
      .cfg_qprof_reserve(cfg_qprof_reserve),
      .cfg_qprof_alpha(cfg_qprof_alpha),
      .cfg_qprof_ecn_en(cfg_qprof_ecn_en),
      .cfg_qprof_ewma_en(cfg_qprof_ewma_en),
      .cfg_qprof_curve(cfg_qprof_curve),
      .cfg_gsel(cfg_gsel),
      .cfg_qsel(cfg_qsel),
      .top_enq_valid_s0(top_enq_valid_s0),
      .top_enq_in_port_s0(top_enq_in_port_s0),
      .top_enq_prio_s0(top_enq_prio_s0),
      .top_enq_out_port_s0(top_enq_out_port_s0),
      .top_enq_queue_s0(top_enq_queue_s0),
      .top_enq_len_s0(top_enq_len_s0),
      .top_enq_tag_s0(top_enq_tag_s0),
      .top_rel_valid_s0(top_rel_valid_s0),
      .top_rel_ect_s0(top_rel_ect_s0),
      .top_rel_in_port_s0(top_rel_in_port_s0),
      .top_rel_prio_s0(top_rel_prio_s0),
      .top_rel_out_port_s0(top_rel_out_port_s0),
      .top_rel_queue_s0(top_rel_queue_s0),
      .top_rel_len_s0(top_rel_len_s0),
      .top_rel_tag_s0(top_rel_tag_s0),
      .acct_pool_us_s0(acct_pool_us_s0),
      .acct_pool_uh_s0(acct_pool_uh_s0),
      .acct_enq_gr_s1(acct_enq_gr_s1),
      .acct_enq_gs_s1(acct_enq_gs_s1),
      .acct_enq_gh_s1(acct_enq_gh_s1),
      .acct_enq_qr_s1(acct_enq_qr_s1),
      .acct_enq_qs_s1(acct_enq_qs_s1),
      .acct_rel_gr_s1(acct_rel_gr_s1),
      .acct_rel_gs_s1(acct_rel_gs_s1),
      .acct_rel_gh_s1(acct_rel_gh_s1),
      .acct_rel_qr_s1(acct_rel_qr_s1),
      .acct_rel_qs_s1(acct_rel_qs_s1),
      .adm_enq_eff_s3(adm_enq_eff_s3),
      .adm_enq_gs_s3(adm_enq_gs_s3),
      .adm_enq_gh_s3(adm_enq_gh_s3),
      .adm_rel_eff_s3(adm_rel_eff_s3),
      .adm_rel_gs_s3(adm_rel_gs_s3),
      .adm_rel_gh_s3(adm_rel_gh_s3),
      .adm_enq_grp_s0(adm_enq_grp_s0),
      .adm_enq_que_s0(adm_enq_que_s0),
      .adm_rel_grp_s0(adm_rel_grp_s0),
      .adm_rel_que_s0(adm_rel_que_s0),
      .enq_grp_s1(enq_grp_s1),
      .enq_que_s1(enq_que_s1),
      .rel_grp_s1(rel_grp_s1),
      .rel_que_s1(rel_que_s1),
      .enq_valid_s1(enq_valid_s1),
      .rel_valid_s1(rel_valid_s1),
      .enq_valid_s2(enq_valid_s2),
      .rel_valid_s2(rel_valid_s2),
      .enq_malformed_s2(enq_malformed_s2),
      .enq_len_s2(enq_len_s2),
      .enq_tag_s2(enq_tag_s2),
      .enq_grp_s2(enq_grp_s2),
      .enq_que_s2(enq_que_s2),
      .enq_in_pidx_s2(enq_in_pidx_s2),
      .enq_out_pidx_s2(enq_out_pidx_s2),
      .enq_lossless_s2(enq_lossless_s2),
      .enq_room_gr_s2(enq_room_gr_s2),
      .enq_room_gs_s2(enq_room_gs_s2),
      .enq_room_gh_s2(enq_room_gh_s2),
      .enq_room_qr_s2(enq_room_qr_s2),
      .enq_room_qs_s2(enq_room_qs_s2),
      .enq_grp_match_s2(enq_grp_match_s2),
      .enq_que_match_s2(enq_que_match_s2),
      .rel_malformed_s2(rel_malformed_s2),
      .rel_len_s2(rel_len_s2),
      .rel_tag_s2(rel_tag_s2),
      .rel_ect_s2(rel_ect_s2),
      .rel_grp_s2(rel_grp_s2),
      .rel_que_s2(rel_que_s2),
      .rel_in_pidx_s2(rel_in_pidx_s2),
      .rel_out_pidx_s2(rel_out_pidx_s2),
      .rel_ecn_en_s2(rel_ecn_en_s2),
      .rel_ewma_en_s2(rel_ewma_en_s2),
      .rel_curve_s2(rel_curve_s2),
      .rel_cnt_gt_s2(rel_cnt_gt_s2),
      .rel_cnt_gh_s2(rel_cnt_gh_s2),
      .rel_cnt_gs_s2(rel_cnt_gs_s2),
      .rel_cnt_qt_s2(rel_cnt_qt_s2),
      .rel_cnt_qs_s2(rel_cnt_qs_s2),
      .rel_grp_match_s2(rel_grp_match_s2),
      .rel_que_match_s2(rel_que_match_s2),
      .pool_room_us_s2(pool_room_us_s2),
      .pool_room_uh_s2(pool_room_uh_s2),
      .enq_same_grp_s2(enq_same_grp_s2),
      .enq_same_que_s2(enq_same_que_s2),
      .enq_len_pair_s2(enq_len_pair_s2),
      .rel_same_grp_s2(rel_same_grp_s2),
      .rel_same_que_s2(rel_same_que_s2),
      .rel_len_pair_s2(rel_len_pair_s2),
      .ewma_weight_s2(ewma_weight_s2)
  );

  // s3 verdicts and deltas
  wire [           1:0] enq_live_s2 = enq_valid_s2 & ~enq_malformed_s2;
  wire [           1:0] rel_live_s2 = rel_valid_s2 & ~rel_malformed_s2;
  wire [2*REASON_W-1:0] enq_reason_s2;
  wire [   2*LEN_W-1:0] enq_gr_s2;
  wire [   2*LEN_W-1:0] enq_gs_s2;
  wire [   2*LEN_W-1:0] enq_gh_s2;
  wire [   2*LEN_W-1:0] enq_qr_s2;
  wire [   2*LEN_W-1:0] enq_qs_s2;
  wire [           1:0] rel_count_err_s2;
  wire [   2*LEN_W-1:0] rel_gr_s2;
  wire [   2*LEN_W-1:0] rel_gs_s2;
  wire [   2*LEN_W-1:0] rel_gh_s2;
  wire [   2*LEN_W-1:0] rel_qr_s2;
  wire [   2*LEN_W-1:0] rel_qs_s2;

  bv_adm_enq #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PRIOS(NUM_PRIOS),
      .NUM_CELLS(NUM_CELLS),
      .ROOM_W   (ROOM_W),
      .PART_W   (PART_W)
  ) u_enq (
      .enq_len_s2      (enq_len_s2),
      .enq_len_pair_s2 (enq_len_pair_s2),
      .enq_live_s2     (enq_live_s2),
      .enq_lossless_s2 (enq_lossless_s2),
      .enq_room_gr_s2  (enq_room_gr_s2),
      .enq_room_gs_s2  (enq_room_gs_s2),
      .enq_room_gh_s2  (enq_room_gh_s2),
      .enq_room_qr_s2  (enq_room_qr_s2),
      .enq_room_qs_s2  (enq_room_qs_s2),
      .pool_room_us_s2 (pool_room_us_s2),
      .pool_room_uh_s2 (pool_room_uh_s2),
      .enq_grp_match_s2(enq_grp_match_s2),
      .enq_que_match_s2(enq_que_match_s2),
      .enq_same_grp_s2 (enq_same_grp_s2),
      .enq_same_que_s2 (enq_same_que_s2),
      .prev_enq_eff    (adm_enq_eff_s3),
      .prev_enq_gr     (adm_enq_gr_s3),
      .prev_enq_gs     (adm_enq_gs_s3),
      .prev_enq_gh     (adm_enq_gh_s3),
      .prev_enq_qr     (adm_enq_qr_s3),
      .prev_enq_qs     (adm_enq_qs_s3),
      .prev_rel_eff    (adm_rel_eff_s3),
      .prev_rel_gr     (adm_rel_gr_s3),
      .prev_rel_gs     (adm_rel_gs_s3),
      .prev_rel_gh     (adm_rel_gh_s3),
      .prev_rel_qr     (adm_rel_qr_s3),
      .prev_rel_qs     (adm_rel_qs_s3),
      .enq_admit_s2    (adm_enq_eff_s2),
      .enq_reason_s2   (enq_reason_s2),
      .enq_gr_s2       (enq_gr_s2),
      .enq_gs_s2       (enq_gs_s2),
      .enq_gh_s2       (enq_gh_s2),
      .enq_qr_s2       (enq_qr_s2),
      .enq_qs_s2       (enq_qs_s2)
  );

  bv_adm_rls #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PRIOS(NUM_PRIOS),
      .NUM_CELLS(NUM_CELLS),
      .ROOM_W   (ROOM_W),
      .PART_W   (PART_W)
  ) u_rls (
      .rel_len_s2      (rel_len_s2),
      .rel_len_pair_s2 (rel_len_pair_s2),
      .rel_live_s2     (rel_live_s2),
      .rel_cnt_gt_s2   (rel_cnt_gt_s2),
      .rel_cnt_gh_s2   (rel_cnt_gh_s2),
      .rel_cnt_gs_s2   (rel_cnt_gs_s2),
      .rel_cnt_qt_s2   (rel_cnt_qt_s2),
      .rel_cnt_qs_s2   (rel_cnt_qs_s2),
      .rel_grp_match_s2(rel_grp_match_s2),
      .rel_que_match_s2(rel_que_match_s2),
      .rel_same_grp_s2 (rel_same_grp_s2),
      .rel_same_que_s2 (rel_same_que_s2),
      .prev_enq_eff    (adm_enq_eff_s3),
      .prev_enq_len    (adm_enq_len_s3),
      .prev_enq_gs     (adm_enq_gs_s3),
      .prev_enq_gh     (adm_enq_gh_s3),
      .prev_enq_qs     (adm_enq_qs_s3),
      .prev_rel_eff    (adm_rel_eff_s3),
      .prev_rel_len    (adm_rel_len_s3),
      .prev_rel_gs     (adm_rel_gs_s3),
      .prev_rel_gh     (adm_rel_gh_s3),
      .prev_rel_qs     (adm_rel_qs_s3),
      .rel_fine_s2     (adm_rel_eff_s2),
      .rel_count_err_s2(rel_count_err_s2),
      .rel_gr_s2       (rel_gr_s2),
      .rel_gs_s2       (rel_gs_s2),
      .rel_gh_s2       (rel_gh_s2),
      .rel_qr_s2       (rel_qr_s2),
      .rel_qs_s2       (rel_qs_s2)
  );

  // s3 registers
  wire [     2*GIDX_W-1:0] enq_grp_s3;
  wire [     2*QIDX_W-1:0] enq_que_s3;
  wire [     2*PIDX_W-1:0] enq_in_pidx_s3;
  wire [     2*PIDX_W-1:0] enq_out_pidx_s3;
  wire [      2*LEN_W-1:0] enq_len_s3;
  wire [      2*LEN_W-1:0] enq_gr_s3;
  wire [      2*LEN_W-1:0] enq_gs_s3;
  wire [      2*LEN_W-1:0] enq_gh_s3;
  wire [      2*LEN_W-1:0] enq_qr_s3;
  wire [      2*LEN_W-1:0] enq_qs_s3;
  wire [   2*REASON_W-1:0] enq_reason_s3;
  wire [      2*TAG_W-1:0] enq_tag_s3;
  wire [     2*GIDX_W-1:0] rel_grp_s3;
  wire [     2*QIDX_W-1:0] rel_que_s3;
  wire [     2*PIDX_W-1:0] rel_in_pidx_s3;
  wire [     2*PIDX_W-1:0] rel_out_pidx_s3;
  wire [      2*LEN_W-1:0] rel_len_s3;
  wire [      2*LEN_W-1:0] rel_gr_s3;
  wire [      2*LEN_W-1:0] rel_gs_s3;
  wire [      2*LEN_W-1:0] rel_gh_s3;
  wire [      2*LEN_W-1:0] rel_qr_s3;
  wire [      2*LEN_W-1:0] rel_qs_s3;
  wire [              1:0] rel_ect_s3;
  wire [              1:0] rel_ecn_en_s3;
  wire [              1:0] rel_ewma_en_s3;
  wire [     2*RERR_W-1:0] rel_error_s3;
  wire [2*CURVE_SEL_W-1:0] rel_curve_s3;
  wire [      2*TAG_W-1:0] rel_tag_s3;

  // valids and event flags load in every cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_enq_eff_s3 <= 2'b00;
      adm_rel_eff_s3 <= 2'b00;
      adm_vrd_valid_s3 <= 2'b00;
      adm_vrd_admit_s3 <= 2'b00;
      adm_rel_valid_s3 <= 2'b00;
      adm_drop_valid_s3 <= 2'b00;
      adm_hovf_valid_s3 <= 2'b00;
      adm_relerr_valid_s3 <= 2'b00;
      adm_malformed_s3 <= 4'b0000;
    end else begin
      adm_enq_eff_s3 <= adm_enq_eff_s2;
      adm_rel_eff_s3 <= adm_rel_eff_s2;
      adm_vrd_valid_s3 <= enq_valid_s2;
      adm_vrd_admit_s3 <= adm_enq_eff_s2;
      adm_rel_valid_s3 <= rel_valid_s2;
      adm_drop_valid_s3 <= enq_live_s2 & ~adm_enq_eff_s2;
      adm_hovf_valid_s3[0] <= enq_live_s2[0] && enq_reason_s2[0+:REASON_W] == RSN_DROP_HDRM;
      adm_hovf_valid_s3[1] <= enq_live_s2[1] && enq_reason_s2[REASON_W+:REASON_W] == RSN_DROP_HDRM;
      adm_relerr_valid_s3 <= rel_count_err_s2;
      adm_malformed_s3 <= {rel_valid_s2 & rel_malformed_s2, enq_valid_s2 & enq_malformed_s2};
    end
  end

  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_enq3
      wire gclk;
      reg [GIDX_W-1:0] grp_s3;
      reg [QIDX_W-1:0] que_s3;
      reg [PIDX_W-1:0] in_pidx_s3;
      reg [PIDX_W-1:0] out_pidx_s3;
      reg [LEN_W-1:0] len_s3;
      reg [LEN_W-1:0] gr_s3;
      reg [LEN_W-1:0] gs_s3;
      reg [LEN_W-1:0] gh_s3;
      reg [LEN_W-1:0] qr_s3;
      reg [LEN_W-1:0] qs_s3;
      reg [REASON_W-1:0] reason_s3;
      reg [TAG_W-1:0] tag_s3;

      bv_clk_gate u_gate (
          .clk(clk),
          .en(pwr_enq_s3_en[lane]),
          .test_en(1'b0),
          .gclk(gclk)
      );

      always @(posedge gclk) begin
        if (enq_valid_s2[lane]) begin
          grp_s3 <= enq_grp_s2[GIDX_W*lane+:GIDX_W];
          que_s3 <= enq_que_s2[QIDX_W*lane+:QIDX_W];
          in_pidx_s3 <= enq_in_pidx_s2[PIDX_W*lane+:PIDX_W];
          out_pidx_s3 <= enq_out_pidx_s2[PIDX_W*lane+:PIDX_W];
          len_s3 <= enq_len_s2[LEN_W*lane+:LEN_W];
          gr_s3 <= enq_gr_s2[LEN_W*lane+:LEN_W];
          gs_s3 <= enq_gs_s2[LEN_W*lane+:LEN_W];
          gh_s3 <= enq_gh_s2[LEN_W*lane+:LEN_W];
          qr_s3 <= enq_qr_s2[LEN_W*lane+:LEN_W];
          qs_s3 <= enq_qs_s2[LEN_W*lane+:LEN_W];
          reason_s3 <= enq_malformed_s2[lane] ? RSN_MALFORMED :
              enq_reason_s2[REASON_W*lane+:REASON_W];
          tag_s3 <= enq_tag_s2[TAG_W*lane+:TAG_W];
        end
      end

      assign enq_grp_s3[GIDX_W*lane+:GIDX_W] = grp_s3;
      assign enq_que_s3[QIDX_W*lane+:QIDX_W] = que_s3;
      assign enq_in_pidx_s3[PIDX_W*lane+:PIDX_W] = in_pidx_s3;
      assign enq_out_pidx_s3[PIDX_W*lane+:PIDX_W] = out_pidx_s3;
      assign enq_len_s3[LEN_W*lane+:LEN_W] = len_s3;
      assign enq_gr_s3[LEN_W*lane+:LEN_W] = gr_s3;
      assign enq_gs_s3[LEN_W*lane+:LEN_W] = gs_s3;
      assign enq_gh_s3[LEN_W*lane+:LEN_W] = gh_s3;
      assign enq_qr_s3[LEN_W*lane+:LEN_W] = qr_s3;
      assign enq_qs_s3[LEN_W*lane+:LEN_W] = qs_s3;
      assign enq_reason_s3[REASON_W*lane+:REASON_W] = reason_s3;
      assign enq_tag_s3[TAG_W*lane+:TAG_W] = tag_s3;
    end

    for (lane = 0; lane < 2; lane = lane + 1) begin : g_rel3
      wire gclk;
      reg [GIDX_W-1:0] grp_s3;
      reg [QIDX_W-1:0] que_s3;
      reg [PIDX_W-1:0] in_pidx_s3;
      reg [PIDX_W-1:0] out_pidx_s3;
      reg [LEN_W-1:0] len_s3;
      reg [LEN_W-1:0] gr_s3;
      reg [LEN_W-1:0] gs_s3;
      reg [LEN_W-1:0] gh_s3;
      reg [LEN_W-1:0] qr_s3;
      reg [LEN_W-1:0] qs_s3;
      reg ect_s3;
      reg ecn_en_s3;
      reg ewma_en_s3;
      reg [RERR_W-1:0] error_s3;
      reg [CURVE_SEL_W-1:0] curve_s3;
      reg [TAG_W-1:0] tag_s3;

      bv_clk_gate u_gate (
          .clk(clk),
          .en(pwr_rel_s3_en[lane]),
          .test_en(1'b0),
          .gclk(gclk)
      );

      always @(posedge gclk) begin
        if (rel_valid_s2[lane]) begin
          grp_s3 <= rel_grp_s2[GIDX_W*lane+:GIDX_W];
          que_s3 <= rel_que_s2[QIDX_W*lane+:QIDX_W];
          in_pidx_s3 <= rel_in_pidx_s2[PIDX_W*lane+:PIDX_W];
          out_pidx_s3 <= rel_out_pidx_s2[PIDX_W*lane+:PIDX_W];
          len_s3 <= rel_len_s2[LEN_W*lane+:LEN_W];
          gr_s3 <= rel_gr_s2[LEN_W*lane+:LEN_W];
          gs_s3 <= rel_gs_s2[LEN_W*lane+:LEN_W];
          gh_s3 <= rel_gh_s2[LEN_W*lane+:LEN_W];
          qr_s3 <= rel_qr_s2[LEN_W*lane+:LEN_W];
          qs_s3 <= rel_qs_s2[LEN_W*lane+:LEN_W];
          ect_s3 <= rel_ect_s2[lane];
          ecn_en_s3 <= rel_ecn_en_s2[lane];
          ewma_en_s3 <= rel_ewma_en_s2[lane];
          error_s3 <= rel_malformed_s2[lane] ? RERR_MALFORMED :
              rel_count_err_s2[lane] ? RERR_COUNT : RERR_NONE;
          curve_s3 <= rel_curve_s2[CURVE_SEL_W*lane+:CURVE_SEL_W];
          tag_s3 <= rel_tag_s2[TAG_W*lane+:TAG_W];
        end
      end

      assign rel_grp_s3[GIDX_W*lane+:GIDX_W] = grp_s3;
      assign rel_que_s3[QIDX_W*lane+:QIDX_W] = que_s3;
      assign rel_in_pidx_s3[PIDX_W*lane+:PIDX_W] = in_pidx_s3;
      assign rel_out_pidx_s3[PIDX_W*lane+:PIDX_W] = out_pidx_s3;
      assign rel_len_s3[LEN_W*lane+:LEN_W] = len_s3;
      assign rel_gr_s3[LEN_W*lane+:LEN_W] = gr_s3;
      assign rel_gs_s3[LEN_W*lane+:LEN_W] = gs_s3;
      assign rel_gh_s3[LEN_W*lane+:LEN_W] = gh_s3;
      assign rel_qr_s3[LEN_W*lane+:LEN_W] = qr_s3;
      assign rel_qs_s3[LEN_W*lane+:LEN_W] = qs_s3;
      assign rel_ect_s3[lane] = ect_s3;
      assign rel_ecn_en_s3[lane] = ecn_en_s3;
      assign rel_ewma_en_s3[lane] = ewma_en_s3;
      assign rel_error_s3[RERR_W*lane+:RERR_W] = error_s3;
      assign rel_curve_s3[CURVE_SEL_W*lane+:CURVE_SEL_W] = curve_s3;
      assign rel_tag_s3[TAG_W*lane+:TAG_W] = tag_s3;
    end
  endgenerate

  // ewma weight of the batch
  wire s3_batch_gclk;

  bv_clk_gate u_s3_batch_gate (
      .clk(clk),
      .en(pwr_batch_s3_en),
      .test_en(1'b0),
      .gclk(s3_batch_gclk)
  );

  always @(posedge s3_batch_gclk) begin
    if (rel_valid_s2 != 2'b00) begin
      adm_ewma_weight_s3 <= ewma_weight_s2;
    end
  end

  // outputs
  assign adm_enq_grp_s1 = enq_grp_s1;
  assign adm_enq_que_s1 = enq_que_s1;
  assign adm_rel_grp_s1 = rel_grp_s1;
  assign adm_rel_que_s1 = rel_que_s1;
  assign adm_enq_valid_s1 = enq_valid_s1;
  assign adm_rel_valid_s1 = rel_valid_s1;
  assign adm_enq_valid_s2 = enq_valid_s2;
  assign adm_enq_que_s2 = enq_que_s2;
  assign adm_rel_que_s2 = rel_que_s2;
  assign adm_enq_len_s2 = enq_len_s2;
  assign adm_rel_len_s2 = rel_len_s2;
  assign adm_rel_valid_s2 = rel_valid_s2;

  assign adm_enq_grp_s3 = enq_grp_s3;
  assign adm_enq_que_s3 = enq_que_s3;
  assign adm_enq_in_port_s3 = enq_in_pidx_s3;
  assign adm_enq_out_port_s3 = enq_out_pidx_s3;
  assign adm_enq_len_s3 = enq_len_s3;
  assign adm_enq_gr_s3 = enq_gr_s3;
  assign adm_enq_gs_s3 = enq_gs_s3;
  assign adm_enq_gh_s3 = enq_gh_s3;
  assign adm_enq_qr_s3 = enq_qr_s3;
  assign adm_enq_qs_s3 = enq_qs_s3;
  assign adm_rel_grp_s3 = rel_grp_s3;
  assign adm_rel_que_s3 = rel_que_s3;
  assign adm_rel_in_port_s3 = rel_in_pidx_s3;
  assign adm_rel_out_port_s3 = rel_out_pidx_s3;
  assign adm_rel_len_s3 = rel_len_s3;
  assign adm_rel_gr_s3 = rel_gr_s3;
  assign adm_rel_gs_s3 = rel_gs_s3;
  assign adm_rel_gh_s3 = rel_gh_s3;
  assign adm_rel_qr_s3 = rel_qr_s3;
  assign adm_rel_qs_s3 = rel_qs_s3;

  assign adm_vrd_reason_s3 = enq_reason_s3;
  assign adm_vrd_tag_s3 = enq_tag_s3;
  assign adm_rel_ect_s3 = rel_ect_s3;
  assign adm_rel_ecn_en_s3 = rel_ecn_en_s3;
  assign adm_rel_ewma_en_s3 = rel_ewma_en_s3;
  assign adm_rel_error_s3 = rel_error_s3;
  assign adm_rel_queue_s3 = rel_que_s3;
  assign adm_rel_curve_s3 = rel_curve_s3;
  assign adm_rel_tag_s3 = rel_tag_s3;
  assign adm_drop_queue_s3 = enq_que_s3;
  assign adm_hovf_group_s3 = enq_grp_s3;

endmodule
