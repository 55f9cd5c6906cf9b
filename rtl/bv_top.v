module bv_top (
    clk_core,
    rst_core_n,
    irq,
    enq0_valid,
    enq0_ready,
    enq0_in_port,
    enq0_prio,
    enq0_out_port,
    enq0_queue,
    enq0_len,
    enq0_tag,
    enq1_valid,
    enq1_ready,
    enq1_in_port,
    enq1_prio,
    enq1_out_port,
    enq1_queue,
    enq1_len,
    enq1_tag,
    vrd0_valid,
    vrd0_ready,
    vrd0_tag,
    vrd0_admit,
    vrd0_reason,
    vrd1_valid,
    vrd1_ready,
    vrd1_tag,
    vrd1_admit,
    vrd1_reason,
    rel0_valid,
    rel0_ready,
    rel0_in_port,
    rel0_prio,
    rel0_out_port,
    rel0_queue,
    rel0_len,
    rel0_ect,
    rel0_tag,
    rel1_valid,
    rel1_ready,
    rel1_in_port,
    rel1_prio,
    rel1_out_port,
    rel1_queue,
    rel1_len,
    rel1_ect,
    rel1_tag,
    rsp0_valid,
    rsp0_ready,
    rsp0_tag,
    rsp0_mark,
    rsp0_error,
    rsp1_valid,
    rsp1_ready,
    rsp1_tag,
    rsp1_mark,
    rsp1_error,
    pfc_valid,
    pfc_ready,
    pfc_class_en,
    pfc_quanta,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr
);

  parameter NUM_PORTS = 4;
  parameter NUM_PRIOS = 8;
  parameter NUM_CELLS = 16384;

  `include "bv_defs.vh"
  `include "bv_widths.vh"

  localparam NUM_LANES = 2;
  localparam STRB_W = APB_DATA_W / 8;

  // verdict and response words as the lanes give them
  localparam VRD_W = TAG_W + 1 + REASON_W;
  localparam RSP_W = TAG_W + 1 + RERR_W;

  input clk_core;
  input rst_core_n;
  output irq;
  input enq0_valid;
  output enq0_ready;
  input [PORT_W-1:0] enq0_in_port;
  input [PRIO_W-1:0] enq0_prio;
  input [PORT_W-1:0] enq0_out_port;
  input [PRIO_W-1:0] enq0_queue;
  input [LEN_W-1:0] enq0_len;
  input [TAG_W-1:0] enq0_tag;
  input enq1_valid;
  output enq1_ready;
  input [PORT_W-1:0] enq1_in_port;
  input [PRIO_W-1:0] enq1_prio;
  input [PORT_W-1:0] enq1_out_port;
  input [PRIO_W-1:0] enq1_queue;
  input [LEN_W-1:0] enq1_len;
  input [TAG_W-1:0] enq1_tag;
  output vrd0_valid;
  input vrd0_ready;
  output [TAG_W-1:0] vrd0_tag;
  output vrd0_admit;
  output [REASON_W-1:0] vrd0_reason;
  output vrd1_valid;
  input vrd1_ready;
  output [TAG_W-1:0] vrd1_tag;
  output vrd1_admit;
  output [REASON_W-1:0] vrd1_reason;
  input rel0_valid;
  output rel0_ready;
  input [PORT_W-1:0] rel0_in_port;
  input [PRIO_W-1:0] rel0_prio;
  input [PORT_W-1:0] rel0_out_port;
  input [PRIO_W-1:0] rel0_queue;
  input [LEN_W-1:0] rel0_len;
  input rel0_ect;
  input [TAG_W-1:0] rel0_tag;
  input rel1_valid;
  output rel1_ready;
  input [PORT_W-1:0] rel1_in_port;
  input [PRIO_W-1:0] rel1_prio;
  input [PORT_W-1:0] rel1_out_port;
  input [PRIO_W-1:0] rel1_queue;
  input [LEN_W-1:0] rel1_len;
  input rel1_ect;
  input [TAG_W-1:0] rel1_tag;
  output rsp0_valid;
  input rsp0_ready;
  output [TAG_W-1:0] rsp0_tag;
  output rsp0_mark;
  output [RERR_W-1:0] rsp0_error;
  output rsp1_valid;
  input rsp1_ready;
  output [TAG_W-1:0] rsp1_tag;
  output rsp1_mark;
  output [RERR_W-1:0] rsp1_error;
  output [NUM_PORTS-1:0] pfc_valid;
  input [NUM_PORTS-1:0] pfc_ready;
  output [NUM_PORTS*PFC_CLASSES-1:0] pfc_class_en;
  output [NUM_PORTS*PFC_CLASSES*QUANTA_W-1:0] pfc_quanta;
  input psel;
  input penable;
  input pwrite;
  input [APB_ADDR_W-1:0] paddr;
  input [APB_DATA_W-1:0] pwdata;
  input [STRB_W-1:0] pstrb;
  input [2:0] pprot;
  output [APB_DATA_W-1:0] prdata;
  output pready;
  output pslverr;

  // reset
  wire rst_n;

  bv_rst_sync u_rst_sync (
      .clk        (clk_core),
      .rst_async_n(rst_core_n),
      .rst_sync_n (rst_n)
  );

  // lanes packed lane 0 first
  wire [NUM_LANES-1:0] enq_valid;
  wire [NUM_LANES*PORT_W-1:0] enq_in_port;
  wire [NUM_LANES*PRIO_W-1:0] enq_prio;
  wire [NUM_LANES*PORT_W-1:0] enq_out_port;
  wire [NUM_LANES*PRIO_W-1:0] enq_queue;
  wire [NUM_LANES*LEN_W-1:0] enq_len;
  wire [NUM_LANES*TAG_W-1:0] enq_tag;
  wire [NUM_LANES-1:0] rel_valid;
  wire [NUM_LANES*PORT_W-1:0] rel_in_port;
  wire [NUM_LANES*PRIO_W-1:0] rel_prio;
  wire [NUM_LANES*PORT_W-1:0] rel_out_port;
  wire [NUM_LANES*PRIO_W-1:0] rel_queue;
  wire [NUM_LANES*LEN_W-1:0] rel_len;
  wire [NUM_LANES-1:0] rel_ect;
  wire [NUM_LANES*TAG_W-1:0] rel_tag;
  wire [NUM_LANES-1:0] vrd_ready;
  wire [NUM_LANES-1:0] rsp_ready;

  assign enq_valid = {enq1_valid, enq0_valid};
  assign enq_in_port = {enq1_in_port, enq0_in_port};
  assign enq_prio = {enq1_prio, enq0_prio};
  assign enq_out_port = {enq1_out_port, enq0_out_port};
  assign enq_queue = {enq1_queue, enq0_queue};
  assign enq_len = {enq1_len, enq0_len};
  assign enq_tag = {enq1_tag, enq0_tag};
  assign rel_valid = {rel1_valid, rel0_valid};
  assign rel_in_port = {rel1_in_port, rel0_in_port};
  assign rel_prio = {rel1_prio, rel0_prio};
  assign rel_out_port = {rel1_out_port, rel0_out_port};
  assign rel_queue = {rel1_queue, rel0_queue};
  assign rel_len = {rel1_len, rel0_len};
  assign rel_ect = {rel1_ect, rel0_ect};
  assign rel_tag = {rel1_tag, rel0_tag};
  assign vrd_ready = {vrd1_ready, vrd0_ready};
  assign rsp_ready = {rsp1_ready, rsp0_ready};

  // stage 0 of the request lanes
  wire [NUM_LANES-1:0] lanes_enq_valid_s0;
  wire [NUM_LANES*PORT_W-1:0] lanes_enq_in_port_s0;
  wire [NUM_LANES*PRIO_W-1:0] lanes_enq_prio_s0;
  wire [NUM_LANES*PORT_W-1:0] lanes_enq_out_port_s0;
  wire [NUM_LANES*PRIO_W-1:0] lanes_enq_queue_s0;
  wire [NUM_LANES*LEN_W-1:0] lanes_enq_len_s0;
  wire [NUM_LANES*TAG_W-1:0] lanes_enq_tag_s0;
  wire [NUM_LANES-1:0] lanes_rel_valid_s0;
  wire [NUM_LANES*PORT_W-1:0] lanes_rel_in_port_s0;
  wire [NUM_LANES*PRIO_W-1:0] lanes_rel_prio_s0;
  wire [NUM_LANES*PORT_W-1:0] lanes_rel_out_port_s0;
  wire [NUM_LANES*PRIO_W-1:0] lanes_rel_queue_s0;
  wire [NUM_LANES*LEN_W-1:0] lanes_rel_len_s0;
  wire [NUM_LANES-1:0] lanes_rel_ect_s0;
  wire [NUM_LANES*TAG_W-1:0] lanes_rel_tag_s0;

  // unit outputs
  wire [NUM_LANES-1:0] adm_enq_valid_s1;
  wire [NUM_LANES-1:0] adm_rel_valid_s1;
  wire [NUM_LANES-1:0] adm_enq_valid_s2;
  wire [NUM_LANES-1:0] adm_rel_valid_s2;
  wire [NUM_LANES*GIDX_W-1:0] adm_rel_group_s3;
  wire [NUM_LANES-1:0] adm_vrd_valid_s3;
  wire [NUM_LANES-1:0] adm_vrd_admit_s3;
  wire [NUM_LANES*REASON_W-1:0] adm_vrd_reason_s3;
  wire [NUM_LANES*TAG_W-1:0] adm_vrd_tag_s3;
  wire [NUM_LANES-1:0] adm_rel_valid_s3;
  wire [NUM_LANES-1:0] adm_rel_ect_s3;
  wire [NUM_LANES-1:0] adm_rel_ecn_en_s3;
  wire [NUM_LANES-1:0] adm_rel_ewma_en_s3;
  wire [NUM_LANES*RERR_W-1:0] adm_rel_error_s3;
  wire [NUM_LANES*QIDX_W-1:0] adm_rel_queue_s3;
  wire [NUM_LANES*CURVE_SEL_W-1:0] adm_rel_curve_s3;
  wire [NUM_LANES*TAG_W-1:0] adm_rel_tag_s3;
  wire [EWMA_WEIGHT_W-1:0] adm_ewma_weight_s3;
  wire [NUM_LANES-1:0] adm_drop_valid_s3;
  wire [NUM_LANES-1:0] adm_hovf_valid_s3;
  wire [NUM_LANES*QIDX_W-1:0] adm_drop_queue_s3;
  wire [NUM_LANES*GIDX_W-1:0] adm_hovf_group_s3;
  wire [NUM_LANES-1:0] adm_relerr_valid_s3;
  wire [2*NUM_LANES-1:0] adm_malformed_s3;
  wire [NUM_GROUPS*CNT_W-1:0] acct_g_res_use;
  wire [NUM_GROUPS*CNT_W-1:0] acct_g_sh_use;
  wire [NUM_GROUPS*CNT_W-1:0] acct_g_hr_use;
  wire [NUM_QUEUES*CNT_W-1:0] acct_q_res_use;
  wire [NUM_QUEUES*CNT_W-1:0] acct_q_sh_use;
  wire [NUM_PORTS*CNT_W-1:0] acct_in_total;
  wire [NUM_PORTS*CNT_W-1:0] acct_out_total;
  wire [CNT_W-1:0] acct_in_sh_use;
  wire [CNT_W-1:0] acct_out_sh_use;
  wire [CNT_W-1:0] acct_hr_use;
  wire [NUM_LANES*CNT_W-1:0] acct_rel_depth_s3;
  wire [NUM_LANES*CNT_W-1:0] acct_rel_depth_end_s3;
  wire [NUM_LANES-1:0] ecn_rsp_valid_s5;
  wire [NUM_LANES-1:0] ecn_rsp_mark_s5;
  wire [NUM_LANES*RERR_W-1:0] ecn_rsp_error_s5;
  wire [NUM_LANES*TAG_W-1:0] ecn_rsp_tag_s5;
  wire [NUM_LANES-1:0] ecn_mark_valid_s5;
  wire [NUM_LANES*QIDX_W-1:0] ecn_mark_queue_s5;
  wire [NUM_QUEUES*EWMA_W-1:0] ecn_q_ewma;
  wire [NUM_GROUPS-1:0] pfc_xoff;
  wire csr_stat_req;
  wire [STAT_IDX_W-1:0] csr_stat_index;
  wire stat_csr_ack;
  wire [STAT_W-1:0] stat_csr_data;
  wire stat_init_done;

  // active configuration
  wire [CNT_W-1:0] cfg_shared_size;
  wire [CNT_W-1:0] cfg_hdrm_size;
  wire [EWMA_WEIGHT_W-1:0] cfg_ewma_weight;
  wire cfg_cg_force;
  wire [NUM_GPROF*CNT_W-1:0] cfg_gprof_reserve;
  wire [NUM_GPROF*CNT_W-1:0] cfg_gprof_hdrm_limit;
  wire [NUM_GPROF*CNT_W-1:0] cfg_gprof_xon_offset;
  wire [NUM_GPROF*ALPHA_W-1:0] cfg_gprof_alpha;
  wire [NUM_GPROF-1:0] cfg_gprof_lossless;
  wire [NUM_QPROF*CNT_W-1:0] cfg_qprof_reserve;
  wire [NUM_QPROF*ALPHA_W-1:0] cfg_qprof_alpha;
  wire [NUM_QPROF-1:0] cfg_qprof_ecn_en;
  wire [NUM_QPROF-1:0] cfg_qprof_ewma_en;
  wire [NUM_QPROF*CURVE_SEL_W-1:0] cfg_qprof_curve;
  wire [NUM_GROUPS*PROF_SEL_W-1:0] cfg_gsel;
  wire [NUM_QUEUES*PROF_SEL_W-1:0] cfg_qsel;
  wire [NUM_CURVES*(NUM_SEGS+1)*CNT_W-1:0] cfg_curve_k;
  wire [NUM_CURVES*NUM_SEGS*PROB_W-1:0] cfg_curve_p;
  wire [NUM_CURVES*NUM_SEGS*SLOPE_W-1:0] cfg_curve_slope;
  wire [NUM_PORTS-1:0] cfg_pfc_en;
  wire [NUM_PORTS*QUANTA_W-1:0] cfg_pfc_quanta;
  wire [NUM_PORTS*REFRESH_W-1:0] cfg_pfc_refresh;
  wire csr_commit;

  // clock enables
  wire pwr_curve_pend_en;
  wire pwr_curve_batch_en;
  wire [NUM_QUEUES-1:0] pwr_ewma_en;
  wire [NUM_LANES-1:0] pwr_rel_s4_en;
  wire [NUM_LANES-1:0] pwr_rel_s5_en;
  wire [NUM_LANES-1:0] pwr_curve_s4_en;
  wire [NUM_LANES-1:0] pwr_curve_s5_en;
  wire [NUM_LANES-1:0] pwr_lfsr_en;
  wire [NUM_STAT-1:0] pwr_stat_acc_en;
  wire pwr_stat_bank_en;
  wire pwr_force;
  wire [NUM_LANES-1:0] pwr_enq_s0_en;
  wire [NUM_LANES-1:0] pwr_rel_s0_en;
  wire [NUM_LANES-1:0] pwr_enq_credit_en;
  wire [NUM_LANES-1:0] pwr_rel_credit_en;
  wire [NUM_LANES-1:0] pwr_enq_s1_en;
  wire [NUM_LANES-1:0] pwr_rel_s1_en;
  wire [NUM_LANES-1:0] pwr_enq_s2_en;
  wire [NUM_LANES-1:0] pwr_rel_s2_en;
  wire [NUM_LANES-1:0] pwr_enq_s3_en;
  wire [NUM_LANES-1:0] pwr_rel_s3_en;
  wire pwr_batch_s1_en;
  wire pwr_batch_s2_en;
  wire pwr_batch_s3_en;
  wire [NUM_GROUPS-1:0] pwr_group_en;
  wire [NUM_QUEUES-1:0] pwr_queue_en;
  wire [NUM_PORTS-1:0] pwr_in_total_en;
  wire [NUM_PORTS-1:0] pwr_out_total_en;
  wire pwr_pool_en;

  // request lanes
  wire [NUM_LANES-1:0] lanes_enq_ready;
  wire [NUM_LANES-1:0] lanes_rel_ready;
  wire [NUM_LANES-1:0] lanes_enq_accept;
  wire [NUM_LANES-1:0] lanes_rel_accept;
  wire [NUM_LANES-1:0] lanes_vrd_valid;
  wire [NUM_LANES*VRD_W-1:0] lanes_vrd_data;
  wire [NUM_LANES-1:0] lanes_vrd_taken;
  wire [NUM_LANES-1:0] lanes_rsp_valid;
  wire [NUM_LANES*RSP_W-1:0] lanes_rsp_data;
  wire [NUM_LANES-1:0] lanes_rsp_taken;

  bv_lanes #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PRIOS(NUM_PRIOS),
      .NUM_CELLS(NUM_CELLS)
  ) u_lanes (
      .clk                  (clk_core),
      .rst_n                (rst_n),
      .top_enq_valid        (enq_valid),
      .top_enq_in_port      (enq_in_port),
      .top_enq_prio         (enq_prio),
      .top_enq_out_port     (enq_out_port),
      .top_enq_queue        (enq_queue),
      .top_enq_len          (enq_len),
      .top_enq_tag          (enq_tag),
      .top_rel_valid        (rel_valid),
      .top_rel_in_port      (rel_in_port),
      .top_rel_prio         (rel_prio),
      .top_rel_out_port     (rel_out_port),
      .top_rel_queue        (rel_queue),
      .top_rel_len          (rel_len),
      .top_rel_ect          (rel_ect),
      .top_rel_tag          (rel_tag),
      .top_vrd_ready        (vrd_ready),
      .top_rsp_ready        (rsp_ready),
      .adm_vrd_valid_s3     (adm_vrd_valid_s3),
      .adm_vrd_admit_s3     (adm_vrd_admit_s3),
      .adm_vrd_reason_s3    (adm_vrd_reason_s3),
      .adm_vrd_tag_s3       (adm_vrd_tag_s3),
      .ecn_rsp_valid_s5     (ecn_rsp_valid_s5),
      .ecn_rsp_mark_s5      (ecn_rsp_mark_s5),
      .ecn_rsp_error_s5     (ecn_rsp_error_s5),
      .ecn_rsp_tag_s5       (ecn_rsp_tag_s5),
      .stat_init_done       (stat_init_done),
      .pwr_force            (pwr_force),
      .pwr_enq_s0_en        (pwr_enq_s0_en),
      .pwr_rel_s0_en        (pwr_rel_s0_en),
      .pwr_enq_credit_en    (pwr_enq_credit_en),
      .pwr_rel_credit_en    (pwr_rel_credit_en),
      .lanes_enq_ready      (lanes_enq_ready),
      .lanes_rel_ready      (lanes_rel_ready),
      .lanes_enq_accept     (lanes_enq_accept),
      .lanes_rel_accept     (lanes_rel_accept),
      .lanes_enq_valid_s0   (lanes_enq_valid_s0),
      .lanes_enq_in_port_s0 (lanes_enq_in_port_s0),
      .lanes_enq_prio_s0    (lanes_enq_prio_s0),
      .lanes_enq_out_port_s0(lanes_enq_out_port_s0),
      .lanes_enq_queue_s0   (lanes_enq_queue_s0),
      .lanes_enq_len_s0     (lanes_enq_len_s0),
      .lanes_enq_tag_s0     (lanes_enq_tag_s0),
      .lanes_rel_valid_s0   (lanes_rel_valid_s0),
      .lanes_rel_in_port_s0 (lanes_rel_in_port_s0),
      .lanes_rel_prio_s0    (lanes_rel_prio_s0),
      .lanes_rel_out_port_s0(lanes_rel_out_port_s0),
      .lanes_rel_queue_s0   (lanes_rel_queue_s0),
      .lanes_rel_len_s0     (lanes_rel_len_s0),
      .lanes_rel_ect_s0     (lanes_rel_ect_s0),
      .lanes_rel_tag_s0     (lanes_rel_tag_s0),
      .lanes_vrd_valid      (lanes_vrd_valid),
      .lanes_vrd_data       (lanes_vrd_data),
      .lanes_vrd_taken      (lanes_vrd_taken),
      .lanes_rsp_valid      (lanes_rsp_valid),
      .lanes_rsp_data       (lanes_rsp_data),
      .lanes_rsp_taken      (lanes_rsp_taken)
  );

  // lane outputs
  assign enq0_ready = lanes_enq_ready[0];
  assign enq1_ready = lanes_enq_ready[1];
  assign rel0_ready = lanes_rel_ready[0];
  assign rel1_ready = lanes_rel_ready[1];
  assign vrd0_valid = lanes_vrd_valid[0];
  assign {vrd0_tag, vrd0_admit, vrd0_reason} = lanes_vrd_data[0+:VRD_W];
  assign vrd1_valid = lanes_vrd_valid[1];
  assign {vrd1_tag, vrd1_admit, vrd1_reason} = lanes_vrd_data[VRD_W+:VRD_W];
  assign rsp0_valid = lanes_rsp_valid[0];
  assign {rsp0_tag, rsp0_mark, rsp0_error} = lanes_rsp_data[0+:RSP_W];
  assign rsp1_valid = lanes_rsp_valid[1];
  assign {rsp1_tag, rsp1_mark, rsp1_error} = lanes_rsp_data[RSP_W+:RSP_W];

  // admission and accounting
  bv_commit #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PRIOS(NUM_PRIOS),
      .NUM_CELLS(NUM_CELLS)
  ) u_commit (
      .clk                  (clk_core),
      .rst_n                (rst_n),
      .top_enq_valid_s0     (lanes_enq_valid_s0),
      .top_enq_in_port_s0   (lanes_enq_in_port_s0),
      .top_enq_prio_s0      (lanes_enq_prio_s0),
      .top_enq_out_port_s0  (lanes_enq_out_port_s0),
      .top_enq_queue_s0     (lanes_enq_queue_s0),
      .top_enq_len_s0       (lanes_enq_len_s0),
      .top_enq_tag_s0       (lanes_enq_tag_s0),
      .top_rel_valid_s0     (lanes_rel_valid_s0),
      .top_rel_in_port_s0   (lanes_rel_in_port_s0),
      .top_rel_prio_s0      (lanes_rel_prio_s0),
      .top_rel_out_port_s0  (lanes_rel_out_port_s0),
      .top_rel_queue_s0     (lanes_rel_queue_s0),
      .top_rel_len_s0       (lanes_rel_len_s0),
      .top_rel_ect_s0       (lanes_rel_ect_s0),
      .top_rel_tag_s0       (lanes_rel_tag_s0),
      .cfg_shared_size      (cfg_shared_size),
      .cfg_hdrm_size        (cfg_hdrm_size),
      .cfg_ewma_weight      (cfg_ewma_weight),
      .cfg_gprof_reserve    (cfg_gprof_reserve),
      .cfg_gprof_hdrm_limit (cfg_gprof_hdrm_limit),
      .cfg_gprof_alpha      (cfg_gprof_alpha),
      .cfg_gprof_lossless   (cfg_gprof_lossless),
      .cfg_qprof_reserve    (cfg_qprof_reserve),
      .cfg_qprof_alpha      (cfg_qprof_alpha),
      .cfg_qprof_ecn_en     (cfg_qprof_ecn_en),
      .cfg_qprof_ewma_en    (cfg_qprof_ewma_en),
      .cfg_qprof_curve      (cfg_qprof_curve),
      .cfg_gsel             (cfg_gsel),
      .cfg_qsel             (cfg_qsel),
      .pwr_enq_s1_en        (pwr_enq_s1_en),
      .pwr_rel_s1_en        (pwr_rel_s1_en),
      .pwr_enq_s2_en        (pwr_enq_s2_en),
      .pwr_rel_s2_en        (pwr_rel_s2_en),
      .pwr_enq_s3_en        (pwr_enq_s3_en),
      .pwr_rel_s3_en        (pwr_rel_s3_en),
      .pwr_batch_s1_en      (pwr_batch_s1_en),
      .pwr_batch_s2_en      (pwr_batch_s2_en),
      .pwr_batch_s3_en      (pwr_batch_s3_en),
      .pwr_group_en         (pwr_group_en),
      .pwr_queue_en         (pwr_queue_en),
      .pwr_in_total_en      (pwr_in_total_en),
      .pwr_out_total_en     (pwr_out_total_en),
      .pwr_pool_en          (pwr_pool_en),
      .adm_enq_valid_s1     (adm_enq_valid_s1),
      .adm_rel_valid_s1     (adm_rel_valid_s1),
      .adm_enq_valid_s2     (adm_enq_valid_s2),
      .adm_rel_valid_s2     (adm_rel_valid_s2),
      .adm_rel_group_s3     (adm_rel_group_s3),
      .adm_vrd_valid_s3     (adm_vrd_valid_s3),
      .adm_vrd_admit_s3     (adm_vrd_admit_s3),
      .adm_vrd_reason_s3    (adm_vrd_reason_s3),
      .adm_vrd_tag_s3       (adm_vrd_tag_s3),
      .adm_rel_valid_s3     (adm_rel_valid_s3),
      .adm_rel_ect_s3       (adm_rel_ect_s3),
      .adm_rel_ecn_en_s3    (adm_rel_ecn_en_s3),
      .adm_rel_ewma_en_s3   (adm_rel_ewma_en_s3),
      .adm_rel_error_s3     (adm_rel_error_s3),
      .adm_rel_queue_s3     (adm_rel_queue_s3),
      .adm_rel_curve_s3     (adm_rel_curve_s3),
      .adm_rel_tag_s3       (adm_rel_tag_s3),
      .adm_ewma_weight_s3   (adm_ewma_weight_s3),
      .adm_drop_valid_s3    (adm_drop_valid_s3),
      .adm_drop_queue_s3    (adm_drop_queue_s3),
      .adm_hovf_valid_s3    (adm_hovf_valid_s3),
      .adm_hovf_group_s3    (adm_hovf_group_s3),
      .adm_relerr_valid_s3  (adm_relerr_valid_s3),
      .adm_malformed_s3     (adm_malformed_s3),
      .acct_g_res_use       (acct_g_res_use),
      .acct_g_sh_use        (acct_g_sh_use),
      .acct_g_hr_use        (acct_g_hr_use),
      .acct_q_res_use       (acct_q_res_use),
      .acct_q_sh_use        (acct_q_sh_use),
      .acct_in_total        (acct_in_total),
      .acct_out_total       (acct_out_total),
      .acct_in_sh_use       (acct_in_sh_use),
      .acct_out_sh_use      (acct_out_sh_use),
      .acct_hr_use          (acct_hr_use),
      .acct_rel_depth_s3    (acct_rel_depth_s3),
      .acct_rel_depth_end_s3(acct_rel_depth_end_s3)
  );

  // marking
  bv_ecn #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PRIOS(NUM_PRIOS),
      .NUM_CELLS(NUM_CELLS)
  ) u_ecn (
      .clk                  (clk_core),
      .rst_n                (rst_n),
      .cfg_curve_k          (cfg_curve_k),
      .cfg_curve_p          (cfg_curve_p),
      .cfg_curve_slope      (cfg_curve_slope),
      .csr_commit           (csr_commit),
      .adm_rel_valid_s3     (adm_rel_valid_s3),
      .adm_rel_error_s3     (adm_rel_error_s3),
      .adm_rel_ect_s3       (adm_rel_ect_s3),
      .adm_rel_queue_s3     (adm_rel_queue_s3),
      .adm_rel_ecn_en_s3    (adm_rel_ecn_en_s3),
      .adm_rel_ewma_en_s3   (adm_rel_ewma_en_s3),
      .adm_rel_curve_s3     (adm_rel_curve_s3),
      .adm_rel_tag_s3       (adm_rel_tag_s3),
      .adm_ewma_weight_s3   (adm_ewma_weight_s3),
      .acct_rel_depth_s3    (acct_rel_depth_s3),
      .acct_rel_depth_end_s3(acct_rel_depth_end_s3),
      .ecn_rsp_valid_s5     (ecn_rsp_valid_s5),
      .ecn_rsp_mark_s5      (ecn_rsp_mark_s5),
      .ecn_rsp_error_s5     (ecn_rsp_error_s5),
      .ecn_rsp_tag_s5       (ecn_rsp_tag_s5),
      .ecn_mark_valid_s5    (ecn_mark_valid_s5),
      .ecn_mark_queue_s5    (ecn_mark_queue_s5),
      .ecn_q_ewma           (ecn_q_ewma),
      .pwr_curve_pend_en    (pwr_curve_pend_en),
      .pwr_curve_batch_en   (pwr_curve_batch_en),
      .pwr_ewma_en          (pwr_ewma_en),
      .pwr_rel_s4_en        (pwr_rel_s4_en),
      .pwr_rel_s5_en        (pwr_rel_s5_en),
      .pwr_curve_s4_en      (pwr_curve_s4_en),
      .pwr_curve_s5_en      (pwr_curve_s5_en),
      .pwr_lfsr_en          (pwr_lfsr_en)
  );

  // flow control, held off until the statistics bank is ready
  wire [NUM_PORTS-1:0] pfc_unit_valid;
  wire [NUM_PORTS-1:0] pfc_unit_ready;

  assign pfc_valid = pfc_unit_valid & {NUM_PORTS{stat_init_done}};
  assign pfc_unit_ready = pfc_ready & {NUM_PORTS{stat_init_done}};

  bv_pfc #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PRIOS(NUM_PRIOS),
      .NUM_CELLS(NUM_CELLS)
  ) u_pfc (
      .clk                 (clk_core),
      .rst_n               (rst_n),
      .pwr_force           (pwr_force),
      .cfg_shared_size     (cfg_shared_size),
      .cfg_gsel            (cfg_gsel),
      .cfg_gprof_alpha     (cfg_gprof_alpha),
      .cfg_gprof_lossless  (cfg_gprof_lossless),
      .cfg_gprof_xon_offset(cfg_gprof_xon_offset),
      .cfg_pfc_en          (cfg_pfc_en),
      .cfg_pfc_quanta      (cfg_pfc_quanta),
      .cfg_pfc_refresh     (cfg_pfc_refresh),
      .acct_g_sh_use       (acct_g_sh_use),
      .acct_g_hr_use       (acct_g_hr_use),
      .acct_in_sh_use      (acct_in_sh_use),
      .pfc_valid           (pfc_unit_valid),
      .pfc_ready           (pfc_unit_ready),
      .pfc_class_en        (pfc_class_en),
      .pfc_quanta          (pfc_quanta),
      .pfc_xoff            (pfc_xoff)
  );

  // statistics
  bv_stat #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PRIOS(NUM_PRIOS),
      .NUM_CELLS(NUM_CELLS)
  ) u_stat (
      .clk              (clk_core),
      .rst_n            (rst_n),
      .cfg_cg_force     (cfg_cg_force),
      .adm_drop_valid_s3(adm_drop_valid_s3),
      .adm_drop_queue_s3(adm_drop_queue_s3),
      .adm_hovf_valid_s3(adm_hovf_valid_s3),
      .adm_hovf_group_s3(adm_hovf_group_s3),
      .ecn_mark_valid_s5(ecn_mark_valid_s5),
      .ecn_mark_queue_s5(ecn_mark_queue_s5),
      .pfc_xoff         (pfc_xoff),
      .csr_stat_req     (csr_stat_req),
      .csr_stat_index   (csr_stat_index),
      .stat_csr_ack     (stat_csr_ack),
      .stat_csr_data    (stat_csr_data),
      .stat_init_done   (stat_init_done),
      .pwr_stat_acc_en  (pwr_stat_acc_en),
      .pwr_stat_bank_en (pwr_stat_bank_en)
  );

  // clock enables
  bv_pwr #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PRIOS(NUM_PRIOS),
      .NUM_CELLS(NUM_CELLS)
  ) u_pwr (
      .clk               (clk_core),
      .rst_n             (rst_n),
      .cfg_cg_force      (cfg_cg_force),
      .csr_commit        (csr_commit),
      .csr_stat_req      (csr_stat_req),
      .csr_stat_index    (csr_stat_index),
      .top_enq_accept    (lanes_enq_accept),
      .top_rel_accept    (lanes_rel_accept),
      .top_enq_ready     (lanes_enq_ready),
      .top_rel_ready     (lanes_rel_ready),
      .top_vrd_taken     (lanes_vrd_taken),
      .top_rsp_taken     (lanes_rsp_taken),
      .top_enq_valid_s0  (lanes_enq_valid_s0),
      .top_rel_valid_s0  (lanes_rel_valid_s0),
      .adm_enq_valid_s1  (adm_enq_valid_s1),
      .adm_rel_valid_s1  (adm_rel_valid_s1),
      .adm_enq_valid_s2  (adm_enq_valid_s2),
      .adm_rel_valid_s2  (adm_rel_valid_s2),
      .adm_rel_group_s3  (adm_rel_group_s3),
      .adm_vrd_valid_s3  (adm_vrd_valid_s3),
      .adm_drop_queue_s3 (adm_drop_queue_s3),
      .adm_hovf_group_s3 (adm_hovf_group_s3),
      .adm_rel_valid_s3  (adm_rel_valid_s3),
      .adm_rel_ect_s3    (adm_rel_ect_s3),
      .adm_rel_ecn_en_s3 (adm_rel_ecn_en_s3),
      .adm_rel_ewma_en_s3(adm_rel_ewma_en_s3),
      .adm_rel_queue_s3  (adm_rel_queue_s3),
      .ecn_mark_queue_s5 (ecn_mark_queue_s5),
      .pfc_xoff          (pfc_xoff),
      .pwr_curve_pend_en (pwr_curve_pend_en),
      .pwr_curve_batch_en(pwr_curve_batch_en),
      .pwr_ewma_en       (pwr_ewma_en),
      .pwr_rel_s4_en     (pwr_rel_s4_en),
      .pwr_rel_s5_en     (pwr_rel_s5_en),
      .pwr_curve_s4_en   (pwr_curve_s4_en),
      .pwr_curve_s5_en   (pwr_curve_s5_en),
      .pwr_lfsr_en       (pwr_lfsr_en),
      .pwr_stat_acc_en   (pwr_stat_acc_en),
      .pwr_stat_bank_en  (pwr_stat_bank_en),
      .pwr_force         (pwr_force),
      .pwr_enq_s0_en     (pwr_enq_s0_en),
      .pwr_rel_s0_en     (pwr_rel_s0_en),
      .pwr_enq_credit_en (pwr_enq_credit_en),
      .pwr_rel_credit_en (pwr_rel_credit_en),
      .pwr_enq_s1_en     (pwr_enq_s1_en),
      .pwr_rel_s1_en     (pwr_rel_s1_en),
      .pwr_enq_s2_en     (pwr_enq_s2_en),
      .pwr_rel_s2_en     (pwr_rel_s2_en),
      .pwr_enq_s3_en     (pwr_enq_s3_en),
      .pwr_rel_s3_en     (pwr_rel_s3_en),
      .pwr_batch_s1_en   (pwr_batch_s1_en),
      .pwr_batch_s2_en   (pwr_batch_s2_en),
      .pwr_batch_s3_en   (pwr_batch_s3_en),
      .pwr_group_en      (pwr_group_en),
      .pwr_queue_en      (pwr_queue_en),
      .pwr_in_total_en   (pwr_in_total_en),
      .pwr_out_total_en  (pwr_out_total_en),
      .pwr_pool_en       (pwr_pool_en)
  );

  // registers
  bv_csr #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PRIOS(NUM_PRIOS),
      .NUM_CELLS(NUM_CELLS)
  ) u_csr (
      .clk                 (clk_core),
      .rst_n               (rst_n),
      .pwr_force           (pwr_force),
      .psel                (psel),
      .penable             (penable),
      .pwrite              (pwrite),
      .paddr               (paddr),
      .pwdata              (pwdata),
      .pstrb               (pstrb),
      .prdata              (prdata),
      .pready              (pready),
      .pslverr             (pslverr),
      .irq                 (irq),
      .stat_init_done      (stat_init_done),
      .adm_hovf_valid_s3   (adm_hovf_valid_s3),
      .adm_relerr_valid_s3 (adm_relerr_valid_s3),
      .adm_malformed_s3    (adm_malformed_s3),
      .acct_g_res_use      (acct_g_res_use),
      .acct_g_sh_use       (acct_g_sh_use),
      .acct_g_hr_use       (acct_g_hr_use),
      .acct_q_res_use      (acct_q_res_use),
      .acct_q_sh_use       (acct_q_sh_use),
      .acct_in_total       (acct_in_total),
      .acct_out_total      (acct_out_total),
      .acct_in_sh_use      (acct_in_sh_use),
      .acct_out_sh_use     (acct_out_sh_use),
      .acct_hr_use         (acct_hr_use),
      .ecn_q_ewma          (ecn_q_ewma),
      .pfc_xoff            (pfc_xoff),
      .csr_stat_req        (csr_stat_req),
      .csr_stat_index      (csr_stat_index),
      .stat_csr_ack        (stat_csr_ack),
      .stat_csr_data       (stat_csr_data),
      .cfg_shared_size     (cfg_shared_size),
      .cfg_hdrm_size       (cfg_hdrm_size),
      .cfg_ewma_weight     (cfg_ewma_weight),
      .cfg_cg_force        (cfg_cg_force),
      .cfg_gprof_reserve   (cfg_gprof_reserve),
      .cfg_gprof_hdrm_limit(cfg_gprof_hdrm_limit),
      .cfg_gprof_xon_offset(cfg_gprof_xon_offset),
      .cfg_gprof_alpha     (cfg_gprof_alpha),
      .cfg_gprof_lossless  (cfg_gprof_lossless),
      .cfg_qprof_reserve   (cfg_qprof_reserve),
      .cfg_qprof_alpha     (cfg_qprof_alpha),
      .cfg_qprof_ecn_en    (cfg_qprof_ecn_en),
      .cfg_qprof_ewma_en   (cfg_qprof_ewma_en),
      .cfg_qprof_curve     (cfg_qprof_curve),
      .cfg_gsel            (cfg_gsel),
      .cfg_qsel            (cfg_qsel),
      .cfg_curve_k         (cfg_curve_k),
      .cfg_curve_p         (cfg_curve_p),
      .cfg_curve_slope     (cfg_curve_slope),
      .cfg_pfc_en          (cfg_pfc_en),
      .cfg_pfc_quanta      (cfg_pfc_quanta),
      .cfg_pfc_refresh     (cfg_pfc_refresh),
      .csr_commit          (csr_commit)
  );

endmodule
