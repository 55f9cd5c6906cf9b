module bv_commit #(
    parameter NUM_PORTS = 4,
    parameter NUM_PRIOS = 8,
    parameter NUM_CELLS = 16384
) (
    clk,
    rst_n,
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
    pwr_enq_s1_en,
    pwr_rel_s1_en,
    pwr_enq_s2_en,
    pwr_rel_s2_en,
    pwr_enq_s3_en,
    pwr_rel_s3_en,
    pwr_batch_s1_en,
    pwr_batch_s2_en,
    pwr_batch_s3_en,
    pwr_group_en,
    pwr_queue_en,
    pwr_in_total_en,
    pwr_out_total_en,
    pwr_pool_en,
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
    adm_enq_valid_s1,
    adm_rel_valid_s1,
    adm_enq_valid_s2,
    adm_rel_valid_s2,
    adm_rel_group_s3,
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
    adm_malformed_s3,
    acct_g_res_use,
    acct_g_sh_use,
    acct_g_hr_use,
    acct_q_res_use,
    acct_q_sh_use,
    acct_in_total,
    acct_out_total,
    acct_in_sh_use,
    acct_out_sh_use,
    acct_hr_use,
    acct_rel_depth_s3,
    acct_rel_depth_end_s3
);

  `include "bv_defs.vh"
  `include "bv_widths.vh"

  input wire clk;
  input wire rst_n;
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
  input wire [1:0] pwr_enq_s1_en;
  input wire [1:0] pwr_rel_s1_en;
  input wire [1:0] pwr_enq_s2_en;
  input wire [1:0] pwr_rel_s2_en;
  input wire [1:0] pwr_enq_s3_en;
  input wire [1:0] pwr_rel_s3_en;
  input wire pwr_batch_s1_en;
  input wire pwr_batch_s2_en;
  input wire pwr_batch_s3_en;
  input wire [NUM_GROUPS-1:0] pwr_group_en;
  input wire [NUM_QUEUES-1:0] pwr_queue_en;
  input wire [NUM_PORTS-1:0] pwr_in_total_en;
  input wire [NUM_PORTS-1:0] pwr_out_total_en;
  input wire pwr_pool_en;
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
  output wire [1:0] adm_enq_valid_s1;
  output wire [1:0] adm_rel_valid_s1;
  output wire [1:0] adm_enq_valid_s2;
  output wire [1:0] adm_rel_valid_s2;
  output wire [2*GIDX_W-1:0] adm_rel_group_s3;
  output wire [1:0] adm_vrd_valid_s3;
  output wire [1:0] adm_vrd_admit_s3;
  output wire [2*REASON_W-1:0] adm_vrd_reason_s3;
  output wire [2*TAG_W-1:0] adm_vrd_tag_s3;
  output wire [1:0] adm_rel_valid_s3;
  output wire [1:0] adm_rel_ect_s3;
  output wire [1:0] adm_rel_ecn_en_s3;
  output wire [1:0] adm_rel_ewma_en_s3;
  output wire [2*RERR_W-1:0] adm_rel_error_s3;
  output wire [2*QIDX_W-1:0] adm_rel_queue_s3;
  output wire [2*CURVE_SEL_W-1:0] adm_rel_curve_s3;
  output wire [2*TAG_W-1:0] adm_rel_tag_s3;
  output wire [EWMA_WEIGHT_W-1:0] adm_ewma_weight_s3;
  output wire [1:0] adm_drop_valid_s3;
  output wire [1:0] adm_hovf_valid_s3;
  output wire [2*QIDX_W-1:0] adm_drop_queue_s3;
  output wire [2*GIDX_W-1:0] adm_hovf_group_s3;
  output wire [1:0] adm_relerr_valid_s3;
  output wire [3:0] adm_malformed_s3;
  output wire [NUM_GROUPS*CNT_W-1:0] acct_g_res_use;
  output wire [NUM_GROUPS*CNT_W-1:0] acct_g_sh_use;
  output wire [NUM_GROUPS*CNT_W-1:0] acct_g_hr_use;
  output wire [NUM_QUEUES*CNT_W-1:0] acct_q_res_use;
  output wire [NUM_QUEUES*CNT_W-1:0] acct_q_sh_use;
  output wire [NUM_PORTS*CNT_W-1:0] acct_in_total;
  output wire [NUM_PORTS*CNT_W-1:0] acct_out_total;
  output wire [CNT_W-1:0] acct_in_sh_use;
  output wire [CNT_W-1:0] acct_out_sh_use;
  output wire [CNT_W-1:0] acct_hr_use;
  output wire [2*CNT_W-1:0] acct_rel_depth_s3;
  output wire [2*CNT_W-1:0] acct_rel_depth_end_s3;

  // lanes between the admission pipeline and the counter bank
  wire [2*GIDX_W-1:0] adm_enq_grp_s0;
  wire [2*QIDX_W-1:0] adm_enq_que_s0;
  wire [2*GIDX_W-1:0] adm_rel_grp_s0;
  wire [2*QIDX_W-1:0] adm_rel_que_s0;
  wire [2*GIDX_W-1:0] adm_enq_grp_s1;
  wire [2*QIDX_W-1:0] adm_enq_que_s1;
  wire [2*GIDX_W-1:0] adm_rel_grp_s1;
  wire [2*QIDX_W-1:0] adm_rel_que_s1;
  wire [2*QIDX_W-1:0] adm_enq_que_s2;
  wire [2*QIDX_W-1:0] adm_rel_que_s2;
  wire [2*LEN_W-1:0] adm_enq_len_s2;
  wire [2*LEN_W-1:0] adm_rel_len_s2;
  wire [1:0] adm_enq_eff_s2;
  wire [1:0] adm_rel_eff_s2;
  wire [1:0] adm_enq_eff_s3;
  wire [2*GIDX_W-1:0] adm_enq_grp_s3;
  wire [2*QIDX_W-1:0] adm_enq_que_s3;
  wire [2*PIDX_W-1:0] adm_enq_in_port_s3;
  wire [2*PIDX_W-1:0] adm_enq_out_port_s3;
  wire [2*LEN_W-1:0] adm_enq_len_s3;
  wire [2*LEN_W-1:0] adm_enq_gr_s3;
  wire [2*LEN_W-1:0] adm_enq_gs_s3;
  wire [2*LEN_W-1:0] adm_enq_gh_s3;
  wire [2*LEN_W-1:0] adm_enq_qr_s3;
  wire [2*LEN_W-1:0] adm_enq_qs_s3;
  wire [1:0] adm_rel_eff_s3;
  wire [2*GIDX_W-1:0] adm_rel_grp_s3;
  wire [2*QIDX_W-1:0] adm_rel_que_s3;
  wire [2*PIDX_W-1:0] adm_rel_in_port_s3;
  wire [2*PIDX_W-1:0] adm_rel_out_port_s3;
  wire [2*LEN_W-1:0] adm_rel_len_s3;
  wire [2*LEN_W-1:0] adm_rel_gr_s3;
  wire [2*LEN_W-1:0] adm_rel_gs_s3;
  wire [2*LEN_W-1:0] adm_rel_gh_s3;
  wire [2*LEN_W-1:0] adm_rel_qr_s3;
  wire [2*LEN_W-1:0] adm_rel_qs_s3;
  wire [CNT_W-1:0] acct_pool_us_s0;
  wire [CNT_W-1:0] acct_pool_uh_s0;
  wire [2*CNT_W-1:0] acct_enq_gr_s1;
  wire [2*CNT_W-1:0] acct_enq_gs_s1;
  wire [2*CNT_W-1:0] acct_enq_gh_s1;
  wire [2*CNT_W-1:0] acct_enq_qr_s1;
  wire [2*CNT_W-1:0] acct_enq_qs_s1;
  wire [2*CNT_W-1:0] acct_rel_gr_s1;
  wire [2*CNT_W-1:0] acct_rel_gs_s1;
  wire [2*CNT_W-1:0] acct_rel_gh_s1;
  wire [2*CNT_W-1:0] acct_rel_qr_s1;
  wire [2*CNT_W-1:0] acct_rel_qs_s1;

  bv_adm #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PRIOS(NUM_PRIOS),
      .NUM_CELLS(NUM_CELLS)
  ) u_adm (
      .clk(clk),
      .rst_n(rst_n),
      .pwr_enq_s1_en(pwr_enq_s1_en),
      .pwr_rel_s1_en(pwr_rel_s1_en),
      .pwr_enq_s2_en(pwr_enq_s2_en),
      .pwr_rel_s2_en(pwr_rel_s2_en),
      .pwr_enq_s3_en(pwr_enq_s3_en),
      .pwr_rel_s3_en(pwr_rel_s3_en),
      .pwr_batch_s1_en(pwr_batch_s1_en),
      .pwr_batch_s2_en(pwr_batch_s2_en),
      .pwr_batch_s3_en(pwr_batch_s3_en),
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
      .adm_enq_grp_s0(adm_enq_grp_s0),
      .adm_enq_que_s0(adm_enq_que_s0),
      .adm_rel_grp_s0(adm_rel_grp_s0),
      .adm_rel_que_s0(adm_rel_que_s0),
      .adm_enq_grp_s1(adm_enq_grp_s1),
      .adm_enq_que_s1(adm_enq_que_s1),
      .adm_rel_grp_s1(adm_rel_grp_s1),
      .adm_rel_que_s1(adm_rel_que_s1),
      .adm_enq_valid_s1(adm_enq_valid_s1),
      .adm_rel_valid_s1(adm_rel_valid_s1),
      .adm_enq_valid_s2(adm_enq_valid_s2),
      .adm_enq_que_s2(adm_enq_que_s2),
      .adm_rel_que_s2(adm_rel_que_s2),
      .adm_enq_len_s2(adm_enq_len_s2),
      .adm_rel_len_s2(adm_rel_len_s2),
      .adm_rel_valid_s2(adm_rel_valid_s2),
      .adm_enq_eff_s2(adm_enq_eff_s2),
      .adm_rel_eff_s2(adm_rel_eff_s2),
      .adm_enq_eff_s3(adm_enq_eff_s3),
      .adm_enq_grp_s3(adm_enq_grp_s3),
      .adm_enq_que_s3(adm_enq_que_s3),
      .adm_enq_in_port_s3(adm_enq_in_port_s3),
      .adm_enq_out_port_s3(adm_enq_out_port_s3),
      .adm_enq_len_s3(adm_enq_len_s3),
      .adm_enq_gr_s3(adm_enq_gr_s3),
      .adm_enq_gs_s3(adm_enq_gs_s3),
      .adm_enq_gh_s3(adm_enq_gh_s3),
      .adm_enq_qr_s3(adm_enq_qr_s3),
      .adm_enq_qs_s3(adm_enq_qs_s3),
      .adm_rel_eff_s3(adm_rel_eff_s3),
      .adm_rel_grp_s3(adm_rel_grp_s3),
      .adm_rel_que_s3(adm_rel_que_s3),
      .adm_rel_in_port_s3(adm_rel_in_port_s3),
      .adm_rel_out_port_s3(adm_rel_out_port_s3),
      .adm_rel_len_s3(adm_rel_len_s3),
      .adm_rel_gr_s3(adm_rel_gr_s3),
      .adm_rel_gs_s3(adm_rel_gs_s3),
      .adm_rel_gh_s3(adm_rel_gh_s3),
      .adm_rel_qr_s3(adm_rel_qr_s3),
      .adm_rel_qs_s3(adm_rel_qs_s3),
      .adm_vrd_valid_s3(adm_vrd_valid_s3),
      .adm_vrd_admit_s3(adm_vrd_admit_s3),
      .adm_vrd_reason_s3(adm_vrd_reason_s3),
      .adm_vrd_tag_s3(adm_vrd_tag_s3),
      .adm_rel_valid_s3(adm_rel_valid_s3),
      .adm_rel_ect_s3(adm_rel_ect_s3),
      .adm_rel_ecn_en_s3(adm_rel_ecn_en_s3),
      .adm_rel_ewma_en_s3(adm_rel_ewma_en_s3),
      .adm_rel_error_s3(adm_rel_error_s3),
      .adm_rel_queue_s3(adm_rel_queue_s3),
      .adm_rel_curve_s3(adm_rel_curve_s3),
      .adm_rel_tag_s3(adm_rel_tag_s3),
      .adm_ewma_weight_s3(adm_ewma_weight_s3),
      .adm_drop_valid_s3(adm_drop_valid_s3),
      .adm_hovf_valid_s3(adm_hovf_valid_s3),
      .adm_drop_queue_s3(adm_drop_queue_s3),
      .adm_hovf_group_s3(adm_hovf_group_s3),
      .adm_relerr_valid_s3(adm_relerr_valid_s3),
      .adm_malformed_s3(adm_malformed_s3)
  );

  bv_acct #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PRIOS(NUM_PRIOS),
      .NUM_CELLS(NUM_CELLS)
  ) u_acct (
      .clk(clk),
      .rst_n(rst_n),
      .pwr_enq_s1_en(pwr_enq_s1_en),
      .pwr_rel_s1_en(pwr_rel_s1_en),
      .pwr_rel_s2_en(pwr_rel_s2_en),
      .pwr_rel_s3_en(pwr_rel_s3_en),
      .pwr_group_en(pwr_group_en),
      .pwr_queue_en(pwr_queue_en),
      .pwr_in_total_en(pwr_in_total_en),
      .pwr_out_total_en(pwr_out_total_en),
      .pwr_pool_en(pwr_pool_en),
      .top_enq_valid_s0(top_enq_valid_s0),
      .top_rel_valid_s0(top_rel_valid_s0),
      .adm_enq_grp_s0(adm_enq_grp_s0),
      .adm_enq_que_s0(adm_enq_que_s0),
      .adm_rel_grp_s0(adm_rel_grp_s0),
      .adm_rel_que_s0(adm_rel_que_s0),
      .adm_enq_grp_s1(adm_enq_grp_s1),
      .adm_enq_que_s1(adm_enq_que_s1),
      .adm_rel_grp_s1(adm_rel_grp_s1),
      .adm_rel_que_s1(adm_rel_que_s1),
      .adm_rel_valid_s1(adm_rel_valid_s1),
      .adm_enq_que_s2(adm_enq_que_s2),
      .adm_rel_que_s2(adm_rel_que_s2),
      .adm_enq_len_s2(adm_enq_len_s2),
      .adm_rel_len_s2(adm_rel_len_s2),
      .adm_rel_valid_s2(adm_rel_valid_s2),
      .adm_enq_eff_s2(adm_enq_eff_s2),
      .adm_rel_eff_s2(adm_rel_eff_s2),
      .adm_enq_eff_s3(adm_enq_eff_s3),
      .adm_enq_grp_s3(adm_enq_grp_s3),
      .adm_enq_que_s3(adm_enq_que_s3),
      .adm_enq_in_port_s3(adm_enq_in_port_s3),
      .adm_enq_out_port_s3(adm_enq_out_port_s3),
      .adm_enq_len_s3(adm_enq_len_s3),
      .adm_enq_gr_s3(adm_enq_gr_s3),
      .adm_enq_gs_s3(adm_enq_gs_s3),
      .adm_enq_gh_s3(adm_enq_gh_s3),
      .adm_enq_qr_s3(adm_enq_qr_s3),
      .adm_enq_qs_s3(adm_enq_qs_s3),
      .adm_rel_eff_s3(adm_rel_eff_s3),
      .adm_rel_grp_s3(adm_rel_grp_s3),
      .adm_rel_que_s3(adm_rel_que_s3),
      .adm_rel_in_port_s3(adm_rel_in_port_s3),
      .adm_rel_out_port_s3(adm_rel_out_port_s3),
      .adm_rel_len_s3(adm_rel_len_s3),
      .adm_rel_gr_s3(adm_rel_gr_s3),
      .adm_rel_gs_s3(adm_rel_gs_s3),
      .adm_rel_gh_s3(adm_rel_gh_s3),
      .adm_rel_qr_s3(adm_rel_qr_s3),
      .adm_rel_qs_s3(adm_rel_qs_s3),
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
      .acct_g_res_use(acct_g_res_use),
      .acct_g_sh_use(acct_g_sh_use),
      .acct_g_hr_use(acct_g_hr_use),
      .acct_q_res_use(acct_q_res_use),
      .acct_q_sh_use(acct_q_sh_use),
      .acct_in_total(acct_in_total),
      .acct_out_total(acct_out_total),
      .acct_in_sh_use(acct_in_sh_use),
      .acct_out_sh_use(acct_out_sh_use),
      .acct_hr_use(acct_hr_use),
      .acct_rel_depth_s3(acct_rel_depth_s3),
      .acct_rel_depth_end_s3(acct_rel_depth_end_s3)
  );

  assign adm_rel_group_s3 = adm_rel_grp_s3;

endmodule
