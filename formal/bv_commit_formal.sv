module bv_commit_formal (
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
    top_rel_tag_s0
);

  localparam NUM_PORTS = 2;
  localparam NUM_PRIOS = 2;
  localparam NUM_CELLS = 32;

  // property checked by this task
  parameter CHECK = 0;
  localparam C_FIELDS = 0;
  localparam C_SPLIT = 1;
  localparam C_VERDICTS = 2;
  localparam C_STAGE2 = 3;
  localparam C_REGS = 5;

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_widths.vh"
  /* verilator lint_on UNUSEDPARAM */

  // sums of every counter fit without wrapping
  localparam SUM_W = CNT_W + 6;
  localparam [SUM_W-1:0] CELLS = NUM_CELLS;

  // a batch in S3 read its configuration this many cycles ago
  localparam CFG_LAG = 3;
  localparam ROOM_W = 13;
  localparam PART_W = LEN_W + 1;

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

  bv_commit #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PRIOS(NUM_PRIOS),
      .NUM_CELLS(NUM_CELLS)
  ) u_commit (
      .clk                  (clk),
      .rst_n                (rst_n),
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
      .top_enq_valid_s0     (top_enq_valid_s0),
      .top_enq_in_port_s0   (top_enq_in_port_s0),
      .top_enq_prio_s0      (top_enq_prio_s0),
      .top_enq_out_port_s0  (top_enq_out_port_s0),
      .top_enq_queue_s0     (top_enq_queue_s0),
      .top_enq_len_s0       (top_enq_len_s0),
      .top_enq_tag_s0       (top_enq_tag_s0),
      .top_rel_valid_s0     (top_rel_valid_s0),
      .top_rel_ect_s0       (top_rel_ect_s0),
      .top_rel_in_port_s0   (top_rel_in_port_s0),
      .top_rel_prio_s0      (top_rel_prio_s0),
      .top_rel_out_port_s0  (top_rel_out_port_s0),
      .top_rel_queue_s0     (top_rel_queue_s0),
      .top_rel_len_s0       (top_rel_len_s0),
      .top_rel_tag_s0       (top_rel_tag_s0),
      .adm_vrd_valid_s3     (),
      .adm_vrd_admit_s3     (),
      .adm_vrd_reason_s3    (),
      .adm_vrd_tag_s3       (),
      .adm_rel_valid_s3     (),
      .adm_rel_ect_s3       (),
      .adm_rel_ecn_en_s3    (),
      .adm_rel_ewma_en_s3   (),
      .adm_rel_error_s3     (),
      .adm_rel_queue_s3     (),
      .adm_rel_curve_s3     (),
      .adm_rel_tag_s3       (),
      .adm_ewma_weight_s3   (),
      .adm_drop_valid_s3    (),
      .adm_hovf_valid_s3    (),
      .adm_drop_queue_s3    (),
      .adm_hovf_group_s3    (),
      .adm_relerr_valid_s3  (),
      .adm_malformed_s3     (),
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
      .acct_rel_depth_s3    (),
      .acct_rel_depth_end_s3()
  );

  // the S2 release block is cut and replaced by its proven contract
  bv_adm_rls_contract #(
      .ROOM_W(13),
      .PART_W(7),
      .ASSUME(1)
  ) u_rls_contract (
      .rel_len_s2      (u_commit.u_adm.u_rls.rel_len_s2),
      .rel_len_pair_s2 (u_commit.u_adm.u_rls.rel_len_pair_s2),
      .rel_live_s2     (u_commit.u_adm.u_rls.rel_live_s2),
      .rel_cnt_gt_s2   (u_commit.u_adm.u_rls.rel_cnt_gt_s2),
      .rel_cnt_gh_s2   (u_commit.u_adm.u_rls.rel_cnt_gh_s2),
      .rel_cnt_gs_s2   (u_commit.u_adm.u_rls.rel_cnt_gs_s2),
      .rel_cnt_qt_s2   (u_commit.u_adm.u_rls.rel_cnt_qt_s2),
      .rel_cnt_qs_s2   (u_commit.u_adm.u_rls.rel_cnt_qs_s2),
      .rel_grp_match_s2(u_commit.u_adm.u_rls.rel_grp_match_s2),
      .rel_que_match_s2(u_commit.u_adm.u_rls.rel_que_match_s2),
      .rel_same_grp_s2 (u_commit.u_adm.u_rls.rel_same_grp_s2),
      .rel_same_que_s2 (u_commit.u_adm.u_rls.rel_same_que_s2),
      .prev_enq_eff    (u_commit.u_adm.u_rls.prev_enq_eff),
      .prev_enq_len    (u_commit.u_adm.u_rls.prev_enq_len),
      .prev_enq_gs     (u_commit.u_adm.u_rls.prev_enq_gs),
      .prev_enq_gh     (u_commit.u_adm.u_rls.prev_enq_gh),
      .prev_enq_qs     (u_commit.u_adm.u_rls.prev_enq_qs),
      .prev_rel_eff    (u_commit.u_adm.u_rls.prev_rel_eff),
      .prev_rel_len    (u_commit.u_adm.u_rls.prev_rel_len),
      .prev_rel_gs     (u_commit.u_adm.u_rls.prev_rel_gs),
      .prev_rel_gh     (u_commit.u_adm.u_rls.prev_rel_gh),
      .prev_rel_qs     (u_commit.u_adm.u_rls.prev_rel_qs),
      .rel_fine_s2     (u_commit.u_adm.u_rls.rel_fine_s2),
      .rel_count_err_s2(u_commit.u_adm.u_rls.rel_count_err_s2),
      .rel_gr_s2       (u_commit.u_adm.u_rls.rel_gr_s2),
      .rel_gs_s2       (u_commit.u_adm.u_rls.rel_gs_s2),
      .rel_gh_s2       (u_commit.u_adm.u_rls.rel_gh_s2),
      .rel_qr_s2       (u_commit.u_adm.u_rls.rel_qr_s2),
      .rel_qs_s2       (u_commit.u_adm.u_rls.rel_qs_s2)
  );

  // the slot totals of the counter bank are cut and replaced by their proven contract
  bv_acct_slot_contract #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PRIOS(NUM_PRIOS),
      .NUM_CELLS(NUM_CELLS),
      .ASSUME   (1)
  ) u_slot_contract (
      .adm_enq_eff_s3     (u_commit.adm_enq_eff_s3),
      .adm_enq_grp_s3     (u_commit.adm_enq_grp_s3),
      .adm_enq_que_s3     (u_commit.adm_enq_que_s3),
      .adm_enq_in_port_s3 (u_commit.adm_enq_in_port_s3),
      .adm_enq_out_port_s3(u_commit.adm_enq_out_port_s3),
      .adm_enq_len_s3     (u_commit.adm_enq_len_s3),
      .adm_enq_gr_s3      (u_commit.adm_enq_gr_s3),
      .adm_enq_gs_s3      (u_commit.adm_enq_gs_s3),
      .adm_enq_gh_s3      (u_commit.adm_enq_gh_s3),
      .adm_enq_qr_s3      (u_commit.adm_enq_qr_s3),
      .adm_enq_qs_s3      (u_commit.adm_enq_qs_s3),
      .adm_rel_eff_s3     (u_commit.adm_rel_eff_s3),
      .adm_rel_grp_s3     (u_commit.adm_rel_grp_s3),
      .adm_rel_que_s3     (u_commit.adm_rel_que_s3),
      .adm_rel_in_port_s3 (u_commit.adm_rel_in_port_s3),
      .adm_rel_out_port_s3(u_commit.adm_rel_out_port_s3),
      .adm_rel_len_s3     (u_commit.adm_rel_len_s3),
      .adm_rel_gr_s3      (u_commit.adm_rel_gr_s3),
      .adm_rel_gs_s3      (u_commit.adm_rel_gs_s3),
      .adm_rel_gh_s3      (u_commit.adm_rel_gh_s3),
      .adm_rel_qr_s3      (u_commit.adm_rel_qr_s3),
      .adm_rel_qs_s3      (u_commit.adm_rel_qs_s3),
      .gr_total           (u_commit.u_acct.gr_total),
      .gs_total           (u_commit.u_acct.gs_total),
      .gh_total           (u_commit.u_acct.gh_total),
      .qr_total           (u_commit.u_acct.qr_total),
      .qs_total           (u_commit.u_acct.qs_total),
      .in_total           (u_commit.u_acct.in_total),
      .out_total          (u_commit.u_acct.out_total)
  );

  // batch in S3, the one the counters take at the next edge
  wire [1:0] enq_eff = u_commit.adm_enq_eff_s3;
  wire [2*GIDX_W-1:0] enq_grp = u_commit.adm_enq_grp_s3;
  wire [2*QIDX_W-1:0] enq_que = u_commit.adm_enq_que_s3;
  wire [2*PIDX_W-1:0] enq_in_port = u_commit.adm_enq_in_port_s3;
  wire [2*PIDX_W-1:0] enq_out_port = u_commit.adm_enq_out_port_s3;
  wire [2*LEN_W-1:0] enq_len = u_commit.adm_enq_len_s3;
  wire [2*LEN_W-1:0] enq_gr = u_commit.adm_enq_gr_s3;
  wire [2*LEN_W-1:0] enq_gs = u_commit.adm_enq_gs_s3;
  wire [2*LEN_W-1:0] enq_gh = u_commit.adm_enq_gh_s3;
  wire [2*LEN_W-1:0] enq_qr = u_commit.adm_enq_qr_s3;
  wire [2*LEN_W-1:0] enq_qs = u_commit.adm_enq_qs_s3;
  wire [1:0] rel_eff = u_commit.adm_rel_eff_s3;
  wire [2*GIDX_W-1:0] rel_grp = u_commit.adm_rel_grp_s3;
  wire [2*QIDX_W-1:0] rel_que = u_commit.adm_rel_que_s3;
  wire [2*PIDX_W-1:0] rel_in_port = u_commit.adm_rel_in_port_s3;
  wire [2*PIDX_W-1:0] rel_out_port = u_commit.adm_rel_out_port_s3;
  wire [2*LEN_W-1:0] rel_len = u_commit.adm_rel_len_s3;
  wire [2*LEN_W-1:0] rel_gr = u_commit.adm_rel_gr_s3;
  wire [2*LEN_W-1:0] rel_gs = u_commit.adm_rel_gs_s3;
  wire [2*LEN_W-1:0] rel_gh = u_commit.adm_rel_gh_s3;
  wire [2*LEN_W-1:0] rel_qr = u_commit.adm_rel_qr_s3;
  wire [2*LEN_W-1:0] rel_qs = u_commit.adm_rel_qs_s3;

  function automatic [SUM_W-1:0] wide;
    input [CNT_W-1:0] value;
    begin
      wide = {{(SUM_W - CNT_W) {1'b0}}, value};
    end
  endfunction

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

  // counters by index
  function automatic [CNT_W-1:0] count_at;
    input [NUM_GROUPS*CNT_W-1:0] bus;
    input [GIDX_W-1:0] index;
    begin
      count_at = bus[CNT_W*index+:CNT_W];
    end
  endfunction

  // contract of the batch in S3 that the proof of the counter bank assumes, checked here
  wire batch_split;
  wire returns_covered;
  wire next_within;

  bv_acct_update_contract #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PRIOS(NUM_PRIOS),
      .NUM_CELLS(NUM_CELLS)
  ) u_update_contract (
      .adm_enq_eff_s3     (enq_eff),
      .adm_enq_grp_s3     (enq_grp),
      .adm_enq_que_s3     (enq_que),
      .adm_enq_in_port_s3 (enq_in_port),
      .adm_enq_out_port_s3(enq_out_port),
      .adm_enq_len_s3     (enq_len),
      .adm_enq_gr_s3      (enq_gr),
      .adm_enq_gs_s3      (enq_gs),
      .adm_enq_gh_s3      (enq_gh),
      .adm_enq_qr_s3      (enq_qr),
      .adm_enq_qs_s3      (enq_qs),
      .adm_rel_eff_s3     (rel_eff),
      .adm_rel_grp_s3     (rel_grp),
      .adm_rel_que_s3     (rel_que),
      .adm_rel_in_port_s3 (rel_in_port),
      .adm_rel_out_port_s3(rel_out_port),
      .adm_rel_len_s3     (rel_len),
      .adm_rel_gr_s3      (rel_gr),
      .adm_rel_gs_s3      (rel_gs),
      .adm_rel_gh_s3      (rel_gh),
      .adm_rel_qr_s3      (rel_qr),
      .adm_rel_qs_s3      (rel_qs),
      .acct_g_res_use     (acct_g_res_use),
      .acct_g_sh_use      (acct_g_sh_use),
      .acct_g_hr_use      (acct_g_hr_use),
      .acct_q_res_use     (acct_q_res_use),
      .acct_q_sh_use      (acct_q_sh_use),
      .acct_in_total      (acct_in_total),
      .acct_out_total     (acct_out_total),
      .acct_in_sh_use     (acct_in_sh_use),
      .acct_out_sh_use    (acct_out_sh_use),
      .acct_hr_use        (acct_hr_use),
      .batch_split        (batch_split),
      .returns_covered    (returns_covered),
      .next_within        (next_within)
  );

  // Proven of the counter bank from the contract of this cycle and the ones before, and used
  // here for the contract of the next cycle only. No counter wraps, and a count forwarded to
  // S2 is the count it becomes.
  always @(*) begin
    if (CHECK != C_FIELDS) begin
      assume (next_within);
    end
  end

  // guarantee of the enqueue decision, split half, assumed here: an admitted request is live and
  // its parts fill both views. The charge half is assumed by the proof of the counter bank.
  wire [1:0] enq_admit_s2 = u_commit.u_adm.u_enq.enq_admit_s2;
  wire [1:0] enq_live_s2 = u_commit.u_adm.u_enq.enq_live_s2;
  wire [2*REASON_W-1:0] enq_reason_s2 = u_commit.u_adm.u_enq.enq_reason_s2;
  wire [2*LEN_W-1:0] enq_part_len_s2 = u_commit.u_adm.u_enq.enq_len_s2;
  wire [2*LEN_W-1:0] enq_gr_s2 = u_commit.u_adm.u_enq.enq_gr_s2;
  wire [2*LEN_W-1:0] enq_gs_s2 = u_commit.u_adm.u_enq.enq_gs_s2;
  wire [2*LEN_W-1:0] enq_gh_s2 = u_commit.u_adm.u_enq.enq_gh_s2;
  wire [2*LEN_W-1:0] enq_qr_s2 = u_commit.u_adm.u_enq.enq_qr_s2;
  wire [2*LEN_W-1:0] enq_qs_s2 = u_commit.u_adm.u_enq.enq_qs_s2;

  reg enq_split_kept;

  always @(*) begin
    enq_split_kept = 1'b1;
    for (int lane = 0; lane < 2; lane++) begin
      enq_split_kept = enq_split_kept && (!enq_admit_s2[lane] || (enq_live_s2[lane] &&
          enq_reason_s2[REASON_W*lane+:REASON_W] == RSN_ADMIT &&
          {2'b00, enq_gr_s2[LEN_W*lane+:LEN_W]} + {2'b00, enq_gs_s2[LEN_W*lane+:LEN_W]} +
          {2'b00, enq_gh_s2[LEN_W*lane+:LEN_W]} == {2'b00, enq_part_len_s2[LEN_W*lane+:LEN_W]} &&
          {2'b00, enq_qr_s2[LEN_W*lane+:LEN_W]} + {2'b00, enq_qs_s2[LEN_W*lane+:LEN_W]} ==
          {2'b00, enq_part_len_s2[LEN_W*lane+:LEN_W]}));
    end
  end

  always @(*) begin
    assume (enq_split_kept);
  end

  // pipeline invariants, each register against the counters and the limits its batch read
  wire [1:0] enq_valid_s1 = u_commit.u_adm.u_operands.enq_valid_s1;
  wire [1:0] enq_malformed_s1 = u_commit.u_adm.u_operands.enq_malformed_s1;
  wire [2*LEN_W-1:0] enq_len_s1 = u_commit.u_adm.u_operands.enq_len_s1;
  wire [2*GIDX_W-1:0] enq_grp_s1 = u_commit.u_adm.u_operands.enq_grp_s1;
  wire [2*QIDX_W-1:0] enq_que_s1 = u_commit.u_adm.u_operands.enq_que_s1;
  wire [2*PIDX_W-1:0] enq_in_pidx_s1 = u_commit.u_adm.u_operands.enq_in_pidx_s1;
  wire [2*PIDX_W-1:0] enq_out_pidx_s1 = u_commit.u_adm.u_operands.enq_out_pidx_s1;
  wire [1:0] rel_valid_s1 = u_commit.u_adm.u_operands.rel_valid_s1;
  wire [1:0] rel_malformed_s1 = u_commit.u_adm.u_operands.rel_malformed_s1;
  wire [2*LEN_W-1:0] rel_len_s1 = u_commit.u_adm.u_operands.rel_len_s1;
  wire [2*GIDX_W-1:0] rel_grp_s1 = u_commit.u_adm.u_operands.rel_grp_s1;
  wire [2*QIDX_W-1:0] rel_que_s1 = u_commit.u_adm.u_operands.rel_que_s1;
  wire [2*PIDX_W-1:0] rel_in_pidx_s1 = u_commit.u_adm.u_operands.rel_in_pidx_s1;
  wire [2*PIDX_W-1:0] rel_out_pidx_s1 = u_commit.u_adm.u_operands.rel_out_pidx_s1;
  wire [2*CNT_W-1:0] fetch_rel_gr_s1 = u_commit.u_acct.rel_gr_s1;
  wire [2*CNT_W-1:0] fetch_rel_gs_s1 = u_commit.u_acct.rel_gs_s1;
  wire [2*CNT_W-1:0] fetch_rel_gh_s1 = u_commit.u_acct.rel_gh_s1;
  wire [2*CNT_W-1:0] fetch_rel_qr_s1 = u_commit.u_acct.rel_qr_s1;
  wire [2*CNT_W-1:0] fetch_rel_qs_s1 = u_commit.u_acct.rel_qs_s1;

  wire [1:0] enq_valid_s2 = u_commit.u_adm.u_operands.enq_valid_s2;
  wire [1:0] enq_malformed_s2 = u_commit.u_adm.u_operands.enq_malformed_s2;
  wire [2*LEN_W-1:0] enq_len_s2 = u_commit.u_adm.u_operands.enq_len_s2;
  wire [2*GIDX_W-1:0] enq_grp_s2 = u_commit.u_adm.u_operands.enq_grp_s2;
  wire [2*QIDX_W-1:0] enq_que_s2 = u_commit.u_adm.u_operands.enq_que_s2;
  wire [2*PIDX_W-1:0] enq_in_pidx_s2 = u_commit.u_adm.u_operands.enq_in_pidx_s2;
  wire [2*PIDX_W-1:0] enq_out_pidx_s2 = u_commit.u_adm.u_operands.enq_out_pidx_s2;
  wire [1:0] rel_valid_s2 = u_commit.u_adm.u_operands.rel_valid_s2;
  wire [1:0] rel_malformed_s2 = u_commit.u_adm.u_operands.rel_malformed_s2;
  wire [2*LEN_W-1:0] rel_len_s2 = u_commit.u_adm.u_operands.rel_len_s2;
  wire [2*GIDX_W-1:0] rel_grp_s2 = u_commit.u_adm.u_operands.rel_grp_s2;
  wire [2*QIDX_W-1:0] rel_que_s2 = u_commit.u_adm.u_operands.rel_que_s2;
  wire [2*PIDX_W-1:0] rel_in_pidx_s2 = u_commit.u_adm.u_operands.rel_in_pidx_s2;
  wire [2*PIDX_W-1:0] rel_out_pidx_s2 = u_commit.u_adm.u_operands.rel_out_pidx_s2;
  wire [2*ROOM_W-1:0] rel_cnt_gt_s2 = u_commit.u_adm.u_operands.rel_cnt_gt_s2;
  wire [2*ROOM_W-1:0] rel_cnt_gh_s2 = u_commit.u_adm.u_operands.rel_cnt_gh_s2;
  wire [2*ROOM_W-1:0] rel_cnt_gs_s2 = u_commit.u_adm.u_operands.rel_cnt_gs_s2;
  wire [2*ROOM_W-1:0] rel_cnt_qt_s2 = u_commit.u_adm.u_operands.rel_cnt_qt_s2;
  wire [2*ROOM_W-1:0] rel_cnt_qs_s2 = u_commit.u_adm.u_operands.rel_cnt_qs_s2;
  wire [7:0] rel_grp_match_s2 = u_commit.u_adm.u_operands.rel_grp_match_s2;
  wire [7:0] rel_que_match_s2 = u_commit.u_adm.u_operands.rel_que_match_s2;
  wire rel_same_grp_s2 = u_commit.u_adm.u_operands.rel_same_grp_s2;
  wire rel_same_que_s2 = u_commit.u_adm.u_operands.rel_same_que_s2;
  wire [PART_W-1:0] rel_len_pair_s2 = u_commit.u_adm.u_operands.rel_len_pair_s2;

  // previous batch, now in S3, ordered {rel1, rel0, enq1, enq0}
  wire [3:0] prev_eff = {rel_eff, enq_eff};
  wire [4*GIDX_W-1:0] prev_grp = {rel_grp, enq_grp};
  wire [4*QIDX_W-1:0] prev_que = {rel_que, enq_que};

  // a well-formed request names its port in the upper bits of its group and queue
  function automatic well_formed;
    input malformed;
    input [LEN_W-1:0] len;
    input [GIDX_W-1:0] grp;
    input [QIDX_W-1:0] que;
    input [PIDX_W-1:0] in_pidx;
    input [PIDX_W-1:0] out_pidx;
    begin
      well_formed = malformed || (len != 0 && in_pidx == grp / NUM_PRIOS &&
          out_pidx == que / NUM_PRIOS);
    end
  endfunction

  reg stage1_consistent;
  reg stage2_consistent;
  reg stage3_consistent;

  always @(*) begin
    stage1_consistent = 1'b1;
    stage2_consistent = 1'b1;
    stage3_consistent = 1'b1;
    for (int lane = 0; lane < 2; lane++) begin
      // S1, read one cycle ago
      if (enq_valid_s1[lane]) begin
        stage1_consistent = stage1_consistent && well_formed(
          enq_malformed_s1[lane],
          enq_len_s1[LEN_W*lane+:LEN_W],
          enq_grp_s1[GIDX_W*lane+:GIDX_W],
          enq_que_s1[QIDX_W*lane+:QIDX_W],
          enq_in_pidx_s1[PIDX_W*lane+:PIDX_W],
          enq_out_pidx_s1[PIDX_W*lane+:PIDX_W]
        );
      end
      if (rel_valid_s1[lane]) begin
        stage1_consistent = stage1_consistent && well_formed(
          rel_malformed_s1[lane],
          rel_len_s1[LEN_W*lane+:LEN_W],
          rel_grp_s1[GIDX_W*lane+:GIDX_W],
          rel_que_s1[QIDX_W*lane+:QIDX_W],
          rel_in_pidx_s1[PIDX_W*lane+:PIDX_W],
          rel_out_pidx_s1[PIDX_W*lane+:PIDX_W]
        ) && fetch_rel_gr_s1[CNT_W*lane+:CNT_W] == count_at(
          acct_g_res_use, rel_grp_s1[GIDX_W*lane+:GIDX_W]
        ) && fetch_rel_gs_s1[CNT_W*lane+:CNT_W] == count_at(
          acct_g_sh_use, rel_grp_s1[GIDX_W*lane+:GIDX_W]
        ) && fetch_rel_gh_s1[CNT_W*lane+:CNT_W] == count_at(
          acct_g_hr_use, rel_grp_s1[GIDX_W*lane+:GIDX_W]
        ) && fetch_rel_qr_s1[CNT_W*lane+:CNT_W] == count_at(
          acct_q_res_use, rel_que_s1[QIDX_W*lane+:QIDX_W]
        ) && fetch_rel_qs_s1[CNT_W*lane+:CNT_W] == count_at(
          acct_q_sh_use, rel_que_s1[QIDX_W*lane+:QIDX_W]
        );
      end

      // S2, read two cycles ago and counted up to the batch before the one in S3
      if (enq_valid_s2[lane]) begin
        stage2_consistent = stage2_consistent && well_formed(
          enq_malformed_s2[lane],
          enq_len_s2[LEN_W*lane+:LEN_W],
          enq_grp_s2[GIDX_W*lane+:GIDX_W],
          enq_que_s2[QIDX_W*lane+:QIDX_W],
          enq_in_pidx_s2[PIDX_W*lane+:PIDX_W],
          enq_out_pidx_s2[PIDX_W*lane+:PIDX_W]
        );
      end
      if (rel_valid_s2[lane]) begin
        stage2_consistent = stage2_consistent && well_formed(
          rel_malformed_s2[lane],
          rel_len_s2[LEN_W*lane+:LEN_W],
          rel_grp_s2[GIDX_W*lane+:GIDX_W],
          rel_que_s2[QIDX_W*lane+:QIDX_W],
          rel_in_pidx_s2[PIDX_W*lane+:PIDX_W],
          rel_out_pidx_s2[PIDX_W*lane+:PIDX_W]
        ) && rel_cnt_gt_s2[ROOM_W*lane+:ROOM_W] == ROOM_W'(wide(
          count_at(acct_g_res_use, rel_grp_s2[GIDX_W*lane+:GIDX_W])
        ) + wide(
          count_at(acct_g_sh_use, rel_grp_s2[GIDX_W*lane+:GIDX_W])
        ) + wide(
          count_at(acct_g_hr_use, rel_grp_s2[GIDX_W*lane+:GIDX_W])
        )) && rel_cnt_gh_s2[ROOM_W*lane+:ROOM_W] == ROOM_W'(count_at(
          acct_g_hr_use, rel_grp_s2[GIDX_W*lane+:GIDX_W]
        )) && rel_cnt_gs_s2[ROOM_W*lane+:ROOM_W] == ROOM_W'(count_at(
          acct_g_sh_use, rel_grp_s2[GIDX_W*lane+:GIDX_W]
        )) && rel_cnt_qt_s2[ROOM_W*lane+:ROOM_W] == ROOM_W'(wide(
          count_at(acct_q_res_use, rel_que_s2[QIDX_W*lane+:QIDX_W])
        ) + wide(
          count_at(acct_q_sh_use, rel_que_s2[QIDX_W*lane+:QIDX_W])
        )) && rel_cnt_qs_s2[ROOM_W*lane+:ROOM_W] == ROOM_W'(count_at(
          acct_q_sh_use, rel_que_s2[QIDX_W*lane+:QIDX_W]
        ));
        for (int prev = 0; prev < 4; prev++) begin
          stage2_consistent = stage2_consistent && (!prev_eff[prev] ||
              (rel_grp_match_s2[4*lane+prev] ==
              (rel_grp_s2[GIDX_W*lane+:GIDX_W] == prev_grp[GIDX_W*prev+:GIDX_W]) &&
              rel_que_match_s2[4*lane+prev] ==
              (rel_que_s2[QIDX_W*lane+:QIDX_W] == prev_que[QIDX_W*prev+:QIDX_W])));
        end
      end

      // S3, charges and returns fill both views and name the ports of their group and queue
      if (enq_eff[lane]) begin
        stage3_consistent = stage3_consistent &&
            {1'b0, enq_gr[LEN_W*lane+:LEN_W]} + {1'b0, enq_gs[LEN_W*lane+:LEN_W]} +
            {1'b0, enq_gh[LEN_W*lane+:LEN_W]} == {1'b0, enq_len[LEN_W*lane+:LEN_W]} &&
            {1'b0, enq_qr[LEN_W*lane+:LEN_W]} + {1'b0, enq_qs[LEN_W*lane+:LEN_W]} ==
            {1'b0, enq_len[LEN_W*lane+:LEN_W]} && well_formed(
          1'b0,
          enq_len[LEN_W*lane+:LEN_W],
          enq_grp[GIDX_W*lane+:GIDX_W],
          enq_que[QIDX_W*lane+:QIDX_W],
          enq_in_port[PIDX_W*lane+:PIDX_W],
          enq_out_port[PIDX_W*lane+:PIDX_W]
        );
      end
      if (rel_eff[lane]) begin
        stage3_consistent = stage3_consistent &&
            {1'b0, rel_gr[LEN_W*lane+:LEN_W]} + {1'b0, rel_gs[LEN_W*lane+:LEN_W]} +
            {1'b0, rel_gh[LEN_W*lane+:LEN_W]} == {1'b0, rel_len[LEN_W*lane+:LEN_W]} &&
            {1'b0, rel_qr[LEN_W*lane+:LEN_W]} + {1'b0, rel_qs[LEN_W*lane+:LEN_W]} ==
            {1'b0, rel_len[LEN_W*lane+:LEN_W]} && well_formed(
          1'b0,
          rel_len[LEN_W*lane+:LEN_W],
          rel_grp[GIDX_W*lane+:GIDX_W],
          rel_que[QIDX_W*lane+:QIDX_W],
          rel_in_port[PIDX_W*lane+:PIDX_W],
          rel_out_port[PIDX_W*lane+:PIDX_W]
        );
      end
    end

    // lanes of one batch
    if (rel_valid_s2 == 2'b11) begin
      stage2_consistent = stage2_consistent &&
          rel_same_grp_s2 == (rel_grp_s2[0+:GIDX_W] == rel_grp_s2[GIDX_W+:GIDX_W]) &&
          rel_same_que_s2 == (rel_que_s2[0+:QIDX_W] == rel_que_s2[QIDX_W+:QIDX_W]) &&
          rel_len_pair_s2 == {1'b0, rel_len_s2[0+:LEN_W]} + {1'b0, rel_len_s2[LEN_W+:LEN_W]};
    end
  end

  // well-formed S2 lanes, carried over from S1
  reg stage2_fields;

  always @(*) begin
    stage2_fields = 1'b1;
    for (int lane = 0; lane < 2; lane++) begin
      stage2_fields = stage2_fields && (!enq_valid_s2[lane] || well_formed(
          enq_malformed_s2[lane],
          enq_len_s2[LEN_W*lane+:LEN_W],
          enq_grp_s2[GIDX_W*lane+:GIDX_W],
          enq_que_s2[QIDX_W*lane+:QIDX_W],
          enq_in_pidx_s2[PIDX_W*lane+:PIDX_W],
          enq_out_pidx_s2[PIDX_W*lane+:PIDX_W]
      )) && (!rel_valid_s2[lane] || well_formed(
          rel_malformed_s2[lane],
          rel_len_s2[LEN_W*lane+:LEN_W],
          rel_grp_s2[GIDX_W*lane+:GIDX_W],
          rel_que_s2[QIDX_W*lane+:QIDX_W],
          rel_in_pidx_s2[PIDX_W*lane+:PIDX_W],
          rel_out_pidx_s2[PIDX_W*lane+:PIDX_W]
      ));
    end
  end

  // a release with an error changes nothing, and neither does an enqueue that is not admitted
  reg verdicts_match;

  always @(*) begin
    verdicts_match = 1'b1;
    for (int lane = 0; lane < 2; lane++) begin
      verdicts_match = verdicts_match && rel_eff[lane] == (u_commit.adm_rel_valid_s3[lane] &&
          u_commit.adm_rel_error_s3[RERR_W*lane+:RERR_W] == RERR_NONE) && (!enq_eff[lane] ||
          (u_commit.adm_vrd_valid_s3[lane] &&
          u_commit.adm_vrd_reason_s3[REASON_W*lane+:REASON_W] == RSN_ADMIT));
    end
  end

  wire contracts_in_domain = u_rls_contract.in_domain;

  // the effective flags are reset, so a batch in reset charges nothing
  wire reset_empty = rst_n || (enq_eff == 2'b00 && rel_eff == 2'b00);

  // values the counters and the S2 and S3 registers take at the next edge
  wire [NUM_GROUPS*CNT_W-1:0] gr_next = u_commit.u_acct.g_res_next;
  wire [NUM_GROUPS*CNT_W-1:0] gs_next = u_commit.u_acct.g_sh_next;
  wire [NUM_GROUPS*CNT_W-1:0] gh_next = u_commit.u_acct.g_hr_next;
  wire [NUM_QUEUES*CNT_W-1:0] qr_next = u_commit.u_acct.q_res_next;
  wire [NUM_QUEUES*CNT_W-1:0] qs_next = u_commit.u_acct.q_sh_next;

  wire [1:0] enq_eff_next = rst_n ? u_commit.u_adm.adm_enq_eff_s2 : 2'b00;
  wire [1:0] rel_eff_next = rst_n ? u_commit.u_adm.adm_rel_eff_s2 : 2'b00;
  wire [1:0] vrd_valid_next = rst_n ? enq_valid_s2 : 2'b00;
  wire [1:0] rel_valid_next = rst_n ? rel_valid_s2 : 2'b00;
  reg [2*GIDX_W-1:0] enq_grp_next;
  reg [2*QIDX_W-1:0] enq_que_next;
  reg [2*PIDX_W-1:0] enq_in_next;
  reg [2*PIDX_W-1:0] enq_out_next;
  reg [2*LEN_W-1:0] enq_len_next;
  reg [2*LEN_W-1:0] enq_gr_next;
  reg [2*LEN_W-1:0] enq_gs_next;
  reg [2*LEN_W-1:0] enq_gh_next;
  reg [2*LEN_W-1:0] enq_qr_next;
  reg [2*LEN_W-1:0] enq_qs_next;
  reg [2*REASON_W-1:0] reason_next;
  reg [2*GIDX_W-1:0] rel_grp_next;
  reg [2*QIDX_W-1:0] rel_que_next;
  reg [2*PIDX_W-1:0] rel_in_next;
  reg [2*PIDX_W-1:0] rel_out_next;
  reg [2*LEN_W-1:0] rel_len_next;
  reg [2*LEN_W-1:0] rel_gr_next;
  reg [2*LEN_W-1:0] rel_gs_next;
  reg [2*LEN_W-1:0] rel_gh_next;
  reg [2*LEN_W-1:0] rel_qr_next;
  reg [2*LEN_W-1:0] rel_qs_next;
  reg [2*RERR_W-1:0] error_next;

  always @(*) begin
    enq_grp_next = enq_grp;
    enq_que_next = enq_que;
    enq_in_next = enq_in_port;
    enq_out_next = enq_out_port;
    enq_len_next = enq_len;
    enq_gr_next = enq_gr;
    enq_gs_next = enq_gs;
    enq_gh_next = enq_gh;
    enq_qr_next = enq_qr;
    enq_qs_next = enq_qs;
    reason_next = u_commit.adm_vrd_reason_s3;
    rel_grp_next = rel_grp;
    rel_que_next = rel_que;
    rel_in_next = rel_in_port;
    rel_out_next = rel_out_port;
    rel_len_next = rel_len;
    rel_gr_next = rel_gr;
    rel_gs_next = rel_gs;
    rel_gh_next = rel_gh;
    rel_qr_next = rel_qr;
    rel_qs_next = rel_qs;
    error_next = u_commit.adm_rel_error_s3;
    for (int lane = 0; lane < 2; lane++) begin
      if (enq_valid_s2[lane]) begin
        enq_grp_next[GIDX_W*lane+:GIDX_W] = enq_grp_s2[GIDX_W*lane+:GIDX_W];
        enq_que_next[QIDX_W*lane+:QIDX_W] = enq_que_s2[QIDX_W*lane+:QIDX_W];
        enq_in_next[PIDX_W*lane+:PIDX_W] = enq_in_pidx_s2[PIDX_W*lane+:PIDX_W];
        enq_out_next[PIDX_W*lane+:PIDX_W] = enq_out_pidx_s2[PIDX_W*lane+:PIDX_W];
        enq_len_next[LEN_W*lane+:LEN_W] = enq_len_s2[LEN_W*lane+:LEN_W];
        enq_gr_next[LEN_W*lane+:LEN_W] = enq_gr_s2[LEN_W*lane+:LEN_W];
        enq_gs_next[LEN_W*lane+:LEN_W] = enq_gs_s2[LEN_W*lane+:LEN_W];
        enq_gh_next[LEN_W*lane+:LEN_W] = enq_gh_s2[LEN_W*lane+:LEN_W];
        enq_qr_next[LEN_W*lane+:LEN_W] = enq_qr_s2[LEN_W*lane+:LEN_W];
        enq_qs_next[LEN_W*lane+:LEN_W] = enq_qs_s2[LEN_W*lane+:LEN_W];
        reason_next[REASON_W*lane+:REASON_W] = enq_malformed_s2[lane] ? RSN_MALFORMED :
            enq_reason_s2[REASON_W*lane+:REASON_W];
      end
      if (rel_valid_s2[lane]) begin
        rel_grp_next[GIDX_W*lane+:GIDX_W] = rel_grp_s2[GIDX_W*lane+:GIDX_W];
        rel_que_next[QIDX_W*lane+:QIDX_W] = rel_que_s2[QIDX_W*lane+:QIDX_W];
        rel_in_next[PIDX_W*lane+:PIDX_W] = rel_in_pidx_s2[PIDX_W*lane+:PIDX_W];
        rel_out_next[PIDX_W*lane+:PIDX_W] = rel_out_pidx_s2[PIDX_W*lane+:PIDX_W];
        rel_len_next[LEN_W*lane+:LEN_W] = rel_len_s2[LEN_W*lane+:LEN_W];
        rel_gr_next[LEN_W*lane+:LEN_W] = u_commit.u_adm.rel_gr_s2[LEN_W*lane+:LEN_W];
        rel_gs_next[LEN_W*lane+:LEN_W] = u_commit.u_adm.rel_gs_s2[LEN_W*lane+:LEN_W];
        rel_gh_next[LEN_W*lane+:LEN_W] = u_commit.u_adm.rel_gh_s2[LEN_W*lane+:LEN_W];
        rel_qr_next[LEN_W*lane+:LEN_W] = u_commit.u_adm.rel_qr_s2[LEN_W*lane+:LEN_W];
        rel_qs_next[LEN_W*lane+:LEN_W] = u_commit.u_adm.rel_qs_s2[LEN_W*lane+:LEN_W];
        error_next[RERR_W*lane+:RERR_W] = rel_malformed_s2[lane] ? RERR_MALFORMED :
            u_commit.u_adm.rel_count_err_s2[lane] ? RERR_COUNT : RERR_NONE;
      end
    end
  end

  wire split_next;
  wire unused_covered_next;
  wire unused_within_next;

  bv_acct_update_contract #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PRIOS(NUM_PRIOS),
      .NUM_CELLS(NUM_CELLS)
  ) u_next_contract (
      .adm_enq_eff_s3     (enq_eff_next),
      .adm_enq_grp_s3     (enq_grp_next),
      .adm_enq_que_s3     (enq_que_next),
      .adm_enq_in_port_s3 (enq_in_next),
      .adm_enq_out_port_s3(enq_out_next),
      .adm_enq_len_s3     (enq_len_next),
      .adm_enq_gr_s3      (enq_gr_next),
      .adm_enq_gs_s3      (enq_gs_next),
      .adm_enq_gh_s3      (enq_gh_next),
      .adm_enq_qr_s3      (enq_qr_next),
      .adm_enq_qs_s3      (enq_qs_next),
      .adm_rel_eff_s3     (rel_eff_next),
      .adm_rel_grp_s3     (rel_grp_next),
      .adm_rel_que_s3     (rel_que_next),
      .adm_rel_in_port_s3 (rel_in_next),
      .adm_rel_out_port_s3(rel_out_next),
      .adm_rel_len_s3     (rel_len_next),
      .adm_rel_gr_s3      (rel_gr_next),
      .adm_rel_gs_s3      (rel_gs_next),
      .adm_rel_gh_s3      (rel_gh_next),
      .adm_rel_qr_s3      (rel_qr_next),
      .adm_rel_qs_s3      (rel_qs_next),
      .acct_g_res_use     (gr_next),
      .acct_g_sh_use      (gs_next),
      .acct_g_hr_use      (gh_next),
      .acct_q_res_use     (qr_next),
      .acct_q_sh_use      (qs_next),
      .acct_in_total      (acct_in_total),
      .acct_out_total     (acct_out_total),
      .acct_in_sh_use     (acct_in_sh_use),
      .acct_out_sh_use    (acct_out_sh_use),
      .acct_hr_use        (acct_hr_use),
      .batch_split        (split_next),
      .returns_covered    (unused_covered_next),
      .next_within        (unused_within_next)
  );

  reg verdicts_next;
  reg stage2_next;
  wire [3:0] prev_eff_next = {rel_eff_next, enq_eff_next};
  wire [4*GIDX_W-1:0] prev_grp_next = {rel_grp_next, enq_grp_next};
  wire [4*QIDX_W-1:0] prev_que_next = {rel_que_next, enq_que_next};

  function automatic [CNT_W-1:0] next_at;
    input [NUM_GROUPS*CNT_W-1:0] bus;
    input [GIDX_W-1:0] index;
    begin
      next_at = bus[CNT_W*index+:CNT_W];
    end
  endfunction

  always @(*) begin
    verdicts_next = 1'b1;
    stage2_next = 1'b1;
    for (int lane = 0; lane < 2; lane++) begin
      verdicts_next = verdicts_next && rel_eff_next[lane] == (rel_valid_next[lane] &&
          error_next[RERR_W*lane+:RERR_W] == RERR_NONE) && (!enq_eff_next[lane] ||
          (vrd_valid_next[lane] && reason_next[REASON_W*lane+:REASON_W] == RSN_ADMIT));
      if (rel_valid_s1[lane]) begin
        stage2_next = stage2_next && u_commit.u_adm.u_operands.rel_cnt_gt_s1[ROOM_W*lane+:ROOM_W] ==
            ROOM_W'(wide(next_at(gr_next, rel_grp_s1[GIDX_W*lane+:GIDX_W])) +
            wide(next_at(gs_next, rel_grp_s1[GIDX_W*lane+:GIDX_W])) +
            wide(next_at(gh_next, rel_grp_s1[GIDX_W*lane+:GIDX_W]))) &&
            u_commit.u_adm.u_operands.rel_cnt_gh_s1[ROOM_W*lane+:ROOM_W] ==
            ROOM_W'(next_at(gh_next, rel_grp_s1[GIDX_W*lane+:GIDX_W])) &&
            u_commit.u_adm.u_operands.rel_cnt_gs_s1[ROOM_W*lane+:ROOM_W] ==
            ROOM_W'(next_at(gs_next, rel_grp_s1[GIDX_W*lane+:GIDX_W])) &&
            u_commit.u_adm.u_operands.rel_cnt_qt_s1[ROOM_W*lane+:ROOM_W] ==
            ROOM_W'(wide(next_at(qr_next, rel_que_s1[QIDX_W*lane+:QIDX_W])) +
            wide(next_at(qs_next, rel_que_s1[QIDX_W*lane+:QIDX_W]))) &&
            u_commit.u_adm.u_operands.rel_cnt_qs_s1[ROOM_W*lane+:ROOM_W] ==
            ROOM_W'(next_at(qs_next, rel_que_s1[QIDX_W*lane+:QIDX_W]));
        for (int prev = 0; prev < 4; prev++) begin
          stage2_next = stage2_next && (!prev_eff_next[prev] ||
              (u_commit.u_adm.u_operands.rel_grp_match_s1[4*lane+prev] ==
              (rel_grp_s1[GIDX_W*lane+:GIDX_W] == prev_grp_next[GIDX_W*prev+:GIDX_W]) &&
              u_commit.u_adm.u_operands.rel_que_match_s1[4*lane+prev] ==
              (rel_que_s1[QIDX_W*lane+:QIDX_W] == prev_que_next[QIDX_W*prev+:QIDX_W])));
        end
      end
    end
    if (rel_valid_s1 == 2'b11) begin
      stage2_next = stage2_next && u_commit.u_adm.u_operands.rel_same_grp_s1 ==
          (rel_grp_s1[0+:GIDX_W] == rel_grp_s1[GIDX_W+:GIDX_W]) &&
          u_commit.u_adm.u_operands.rel_same_que_s1 ==
          (rel_que_s1[0+:QIDX_W] == rel_que_s1[QIDX_W+:QIDX_W]) &&
          u_commit.u_adm.u_operands.rel_len_pair_s1 ==
          {1'b0, rel_len_s1[0+:LEN_W]} + {1'b0, rel_len_s1[LEN_W+:LEN_W]};
    end
  end

  // the next values above, one cycle later, against the registers of bv_commit
  reg [1:0] held_enq_eff = 2'b00;
  reg [1:0] held_rel_eff = 2'b00;
  reg [1:0] held_vrd_valid = 2'b00;
  reg [1:0] held_rel_valid = 2'b00;
  reg [1:0] held_rel_valid_s2 = 2'b00;
  reg [2*GIDX_W-1:0] held_enq_grp;
  reg [2*QIDX_W-1:0] held_enq_que;
  reg [2*PIDX_W-1:0] held_enq_in;
  reg [2*PIDX_W-1:0] held_enq_out;
  reg [2*LEN_W-1:0] held_enq_len;
  reg [5*2*LEN_W-1:0] held_enq_parts;
  reg [2*REASON_W-1:0] held_reason;
  reg [2*GIDX_W-1:0] held_rel_grp;
  reg [2*QIDX_W-1:0] held_rel_que;
  reg [2*PIDX_W-1:0] held_rel_in;
  reg [2*PIDX_W-1:0] held_rel_out;
  reg [2*LEN_W-1:0] held_rel_len;
  reg [5*2*LEN_W-1:0] held_rel_parts;
  reg [2*RERR_W-1:0] held_error;
  reg [5*2*ROOM_W-1:0] held_counts;
  reg [7:0] held_grp_match;
  reg [7:0] held_que_match;
  reg held_same_grp;
  reg held_same_que;
  reg [PART_W-1:0] held_len_pair;

  always @(posedge clk) begin
    held_enq_eff <= enq_eff_next;
    held_rel_eff <= rel_eff_next;
    held_vrd_valid <= vrd_valid_next;
    held_rel_valid <= rel_valid_next;
    held_rel_valid_s2 <= rst_n ? rel_valid_s1 : 2'b00;
    held_enq_grp <= enq_grp_next;
    held_enq_que <= enq_que_next;
    held_enq_in <= enq_in_next;
    held_enq_out <= enq_out_next;
    held_enq_len <= enq_len_next;
    held_enq_parts <= {enq_gr_next, enq_gs_next, enq_gh_next, enq_qr_next, enq_qs_next};
    held_reason <= reason_next;
    held_rel_grp <= rel_grp_next;
    held_rel_que <= rel_que_next;
    held_rel_in <= rel_in_next;
    held_rel_out <= rel_out_next;
    held_rel_len <= rel_len_next;
    held_rel_parts <= {rel_gr_next, rel_gs_next, rel_gh_next, rel_qr_next, rel_qs_next};
    held_error <= error_next;
    held_counts <= {
      u_commit.u_adm.u_operands.rel_cnt_gt_s1,
      u_commit.u_adm.u_operands.rel_cnt_gh_s1,
      u_commit.u_adm.u_operands.rel_cnt_gs_s1,
      u_commit.u_adm.u_operands.rel_cnt_qt_s1,
      u_commit.u_adm.u_operands.rel_cnt_qs_s1
    };
    held_grp_match <= u_commit.u_adm.u_operands.rel_grp_match_s1;
    held_que_match <= u_commit.u_adm.u_operands.rel_que_match_s1;
    held_same_grp <= u_commit.u_adm.u_operands.rel_same_grp_s1;
    held_same_que <= u_commit.u_adm.u_operands.rel_same_que_s1;
    held_len_pair <= u_commit.u_adm.u_operands.rel_len_pair_s1;
  end

  reg regs_follow;

  always @(*) begin
    regs_follow = enq_eff == held_enq_eff && rel_eff == held_rel_eff &&
        u_commit.adm_vrd_valid_s3 == held_vrd_valid && u_commit.adm_rel_valid_s3 == held_rel_valid &&
        rel_valid_s2 == held_rel_valid_s2;
    if (started) begin
      regs_follow = regs_follow && enq_grp == held_enq_grp && enq_que == held_enq_que &&
          enq_in_port == held_enq_in && enq_out_port == held_enq_out && enq_len == held_enq_len &&
          {enq_gr, enq_gs, enq_gh, enq_qr, enq_qs} == held_enq_parts &&
          u_commit.adm_vrd_reason_s3 == held_reason && rel_grp == held_rel_grp &&
          rel_que == held_rel_que && rel_in_port == held_rel_in && rel_out_port == held_rel_out &&
          rel_len == held_rel_len && {rel_gr, rel_gs, rel_gh, rel_qr, rel_qs} == held_rel_parts &&
          u_commit.adm_rel_error_s3 == held_error;
      for (int lane = 0; lane < 2; lane++) begin
        if (rel_valid_s2[lane]) begin
          regs_follow = regs_follow &&
              {rel_cnt_gt_s2[ROOM_W*lane+:ROOM_W], rel_cnt_gh_s2[ROOM_W*lane+:ROOM_W],
              rel_cnt_gs_s2[ROOM_W*lane+:ROOM_W], rel_cnt_qt_s2[ROOM_W*lane+:ROOM_W],
              rel_cnt_qs_s2[ROOM_W*lane+:ROOM_W]} == {held_counts[4*2*ROOM_W+ROOM_W*lane+:ROOM_W],
              held_counts[3*2*ROOM_W+ROOM_W*lane+:ROOM_W], held_counts[2*2*ROOM_W+ROOM_W*lane+:ROOM_W],
              held_counts[2*ROOM_W+ROOM_W*lane+:ROOM_W], held_counts[ROOM_W*lane+:ROOM_W]} &&
              rel_grp_match_s2[4*lane+:4] == held_grp_match[4*lane+:4] &&
              rel_que_match_s2[4*lane+:4] == held_que_match[4*lane+:4];
        end
      end
      if (rel_valid_s2 == 2'b11) begin
        regs_follow = regs_follow && rel_same_grp_s2 == held_same_grp &&
            rel_same_que_s2 == held_same_que && rel_len_pair_s2 == held_len_pair;
      end
    end
  end

  always @(*) begin
    if (CHECK == C_REGS) begin
      assert (regs_follow);
    end
  end

  // The counters and the S2 and S3 registers load the values above, so a property proven of
  // them holds of the registers one cycle later. Field and fetch invariants carry over by
  // themselves and are proven by plain induction. The contract window of the release decision
  // and the returns of the next batch are proven by bv_commit_returns.
  always @(*) begin
    if (CHECK == C_REGS) begin
    end else if (CHECK == C_FIELDS) begin
      assert (reset_empty);
      assert (stage1_consistent);
      assert (stage2_fields);
    end else begin
      assume (reset_empty);
      assume (stage1_consistent);
      assume (stage2_consistent);
      assume (batch_split);
      assume (returns_covered);
      assume (verdicts_match);
      assume (contracts_in_domain);
      if (CHECK == C_SPLIT) begin
        assert (split_next);
      end
      if (CHECK == C_VERDICTS) begin
        assert (verdicts_next);
      end
      if (CHECK == C_STAGE2) begin
        assert (stage2_next);
      end
    end
  end

endmodule
