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

  function automatic [SUM_W-1:0] larger;
    input [SUM_W-1:0] first;
    input [SUM_W-1:0] second;
    begin
      larger = (first > second) ? first : second;
    end
  endfunction

  // the S1 saturation of a difference to the 13-bit window
  function automatic [ROOM_W-1:0] saturate;
    input [CNT_W-1:0] limit;
    input [CNT_W-1:0] count;
    reg signed [SUM_W:0] value;
    begin
      value = $signed({1'b0, wide(limit)}) - $signed({1'b0, wide(count)});
      if (value < -128) begin
        saturate = -13'sd128;
      end else if (value > 256) begin
        saturate = 13'sd256;
      end else begin
        saturate = value[ROOM_W-1:0];
      end
    end
  endfunction

  // the same difference before saturation, modulo 2^13
  function automatic [ROOM_W-1:0] difference;
    input [CNT_W-1:0] limit;
    input [CNT_W-1:0] count;
    begin
      difference = {{(ROOM_W - CNT_W) {1'b0}}, limit} - {{(ROOM_W - CNT_W) {1'b0}}, count};
    end
  endfunction

  function automatic in_window;
    input [ROOM_W-1:0] room;
    begin
      in_window = $signed(room) >= -128 && $signed(room) <= 256;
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

  // limits of the active set, per group and queue
  wire [CNT_W-1:0] gprof_reserve[0:NUM_GPROF-1];
  wire [CNT_W-1:0] gprof_hdrm_limit[0:NUM_GPROF-1];
  wire [CNT_W-1:0] qprof_reserve[0:NUM_QPROF-1];
  wire [NUM_GROUPS*CNT_W-1:0] grp_reserve;
  wire [NUM_GROUPS*CNT_W-1:0] grp_hdrm_limit;
  wire [NUM_GROUPS-1:0] grp_lossless;
  wire [NUM_QUEUES*CNT_W-1:0] que_reserve;

  genvar index;

  generate
    for (index = 0; index < NUM_GPROF; index = index + 1) begin : g_gprof
      assign gprof_reserve[index] = cfg_gprof_reserve[CNT_W*index+:CNT_W];
      assign gprof_hdrm_limit[index] = cfg_gprof_hdrm_limit[CNT_W*index+:CNT_W];
    end

    for (index = 0; index < NUM_QPROF; index = index + 1) begin : g_qprof
      assign qprof_reserve[index] = cfg_qprof_reserve[CNT_W*index+:CNT_W];
    end

    for (index = 0; index < NUM_GROUPS; index = index + 1) begin : g_grp_limit
      wire [PROF_SEL_W-1:0] profile = cfg_gsel[PROF_SEL_W*index+:PROF_SEL_W];
      assign grp_reserve[CNT_W*index+:CNT_W] = gprof_reserve[profile];
      assign grp_hdrm_limit[CNT_W*index+:CNT_W] = gprof_hdrm_limit[profile];
      assign grp_lossless[index] = cfg_gprof_lossless[profile];
    end

    for (index = 0; index < NUM_QUEUES; index = index + 1) begin : g_que_limit
      wire [PROF_SEL_W-1:0] profile = cfg_qsel[PROF_SEL_W*index+:PROF_SEL_W];
      assign que_reserve[CNT_W*index+:CNT_W] = qprof_reserve[profile];
    end
  endgenerate

  // the same limits for the batches in S1, S2 and S3, read 1, 2 and 3 cycles ago
  reg [CFG_LAG*CNT_W-1:0] past_shared_size;
  reg [CFG_LAG*CNT_W-1:0] past_hdrm_size;
  reg [CFG_LAG*NUM_GROUPS*CNT_W-1:0] past_grp_reserve;
  reg [CFG_LAG*NUM_GROUPS*CNT_W-1:0] past_grp_hdrm_limit;
  reg [CFG_LAG*NUM_GROUPS-1:0] past_grp_lossless;
  reg [CFG_LAG*NUM_QUEUES*CNT_W-1:0] past_que_reserve;

  always @(posedge clk) begin
    past_shared_size <= {past_shared_size[0+:(CFG_LAG-1)*CNT_W], cfg_shared_size};
    past_hdrm_size <= {past_hdrm_size[0+:(CFG_LAG-1)*CNT_W], cfg_hdrm_size};
    past_grp_reserve <= {past_grp_reserve[0+:(CFG_LAG-1)*NUM_GROUPS*CNT_W], grp_reserve};
    past_grp_hdrm_limit <= {past_grp_hdrm_limit[0+:(CFG_LAG-1)*NUM_GROUPS*CNT_W], grp_hdrm_limit};
    past_grp_lossless <= {past_grp_lossless[0+:(CFG_LAG-1)*NUM_GROUPS], grp_lossless};
    past_que_reserve <= {past_que_reserve[0+:(CFG_LAG-1)*NUM_QUEUES*CNT_W], que_reserve};
  end

  function automatic [CNT_W-1:0] shared_size_at;
    input integer age;
    begin
      shared_size_at = past_shared_size[CNT_W*(age-1)+:CNT_W];
    end
  endfunction

  function automatic [CNT_W-1:0] hdrm_size_at;
    input integer age;
    begin
      hdrm_size_at = past_hdrm_size[CNT_W*(age-1)+:CNT_W];
    end
  endfunction

  function automatic [CNT_W-1:0] grp_reserve_at;
    input integer age;
    input [GIDX_W-1:0] grp;
    begin
      grp_reserve_at = past_grp_reserve[NUM_GROUPS*CNT_W*(age-1)+CNT_W*grp+:CNT_W];
    end
  endfunction

  function automatic [CNT_W-1:0] grp_hdrm_limit_at;
    input integer age;
    input [GIDX_W-1:0] grp;
    begin
      grp_hdrm_limit_at = past_grp_hdrm_limit[NUM_GROUPS*CNT_W*(age-1)+CNT_W*grp+:CNT_W];
    end
  endfunction

  function automatic grp_lossless_at;
    input integer age;
    input [GIDX_W-1:0] grp;
    begin
      grp_lossless_at = past_grp_lossless[NUM_GROUPS*(age-1)+grp];
    end
  endfunction

  function automatic [CNT_W-1:0] que_reserve_at;
    input integer age;
    input [QIDX_W-1:0] que;
    begin
      que_reserve_at = past_que_reserve[NUM_QUEUES*CNT_W*(age-1)+CNT_W*que+:CNT_W];
    end
  endfunction

  // largest ingress limits a batch in flight may still use
  reg [CNT_W-1:0] held_shared_size;
  reg [CNT_W-1:0] held_hdrm_size;
  reg [NUM_GROUPS*CNT_W-1:0] held_grp_reserve;

  always @(*) begin
    held_shared_size = cfg_shared_size;
    held_hdrm_size   = cfg_hdrm_size;
    held_grp_reserve = grp_reserve;
    for (int age = 1; age <= CFG_LAG; age++) begin
      if (shared_size_at(age) > held_shared_size) begin
        held_shared_size = shared_size_at(age);
      end
      if (hdrm_size_at(age) > held_hdrm_size) begin
        held_hdrm_size = hdrm_size_at(age);
      end
      for (int grp = 0; grp < NUM_GROUPS; grp++) begin
        if (grp_reserve_at(age, grp) > held_grp_reserve[CNT_W*grp+:CNT_W]) begin
          held_grp_reserve[CNT_W*grp+:CNT_W] = grp_reserve_at(age, grp);
        end
      end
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

  // shadow counters at the width of the sums, each moved by the slots that hit it. The sums
  // below are taken over them because the solver can reorder their additions.
  localparam NUM_SLOTS = 4;

  wire [NUM_SLOTS-1:0] slot_eff = {rel_eff, enq_eff};
  wire [NUM_SLOTS*GIDX_W-1:0] slot_grp = {rel_grp, enq_grp};
  wire [NUM_SLOTS*QIDX_W-1:0] slot_que = {rel_que, enq_que};
  wire [NUM_SLOTS*PIDX_W-1:0] slot_in = {rel_in_port, enq_in_port};
  wire [NUM_SLOTS*PIDX_W-1:0] slot_out = {rel_out_port, enq_out_port};
  wire [NUM_SLOTS*LEN_W-1:0] slot_len = {rel_len, enq_len};
  wire [NUM_SLOTS*LEN_W-1:0] slot_gr = {rel_gr, enq_gr};
  wire [NUM_SLOTS*LEN_W-1:0] slot_gs = {rel_gs, enq_gs};
  wire [NUM_SLOTS*LEN_W-1:0] slot_gh = {rel_gh, enq_gh};
  wire [NUM_SLOTS*LEN_W-1:0] slot_qr = {rel_qr, enq_qr};
  wire [NUM_SLOTS*LEN_W-1:0] slot_qs = {rel_qs, enq_qs};

  // one slot's signed contribution when it hits, charges first
  function automatic [SUM_W-1:0] take;
    input integer slot;
    input hit;
    input [NUM_SLOTS*LEN_W-1:0] field;
    reg [SUM_W-1:0] cells;
    begin
      cells = hit ? {{(SUM_W - LEN_W) {1'b0}}, field[LEN_W*slot+:LEN_W]} : {SUM_W{1'b0}};
      take  = (slot < 2) ? cells : -cells;
    end
  endfunction

  function automatic grp_hit;
    input integer slot;
    input integer grp;
    begin
      grp_hit = slot_eff[slot] && slot_grp[GIDX_W*slot+:GIDX_W] == grp;
    end
  endfunction

  function automatic que_hit;
    input integer slot;
    input integer que;
    begin
      que_hit = slot_eff[slot] && slot_que[QIDX_W*slot+:QIDX_W] == que;
    end
  endfunction

  function automatic in_hit;
    input integer slot;
    input integer port;
    begin
      in_hit = slot_eff[slot] && slot_in[PIDX_W*slot+:PIDX_W] == port;
    end
  endfunction

  function automatic out_hit;
    input integer slot;
    input integer port;
    begin
      out_hit = slot_eff[slot] && slot_out[PIDX_W*slot+:PIDX_W] == port;
    end
  endfunction

  reg [SUM_W-1:0] shadow_gr[0:NUM_GROUPS-1];
  reg [SUM_W-1:0] shadow_gs[0:NUM_GROUPS-1];
  reg [SUM_W-1:0] shadow_gh[0:NUM_GROUPS-1];
  reg [SUM_W-1:0] shadow_qr[0:NUM_QUEUES-1];
  reg [SUM_W-1:0] shadow_qs[0:NUM_QUEUES-1];
  reg [SUM_W-1:0] shadow_in[0:NUM_PORTS-1];
  reg [SUM_W-1:0] shadow_out[0:NUM_PORTS-1];
  reg [SUM_W-1:0] shadow_us;
  reg [SUM_W-1:0] shadow_uh;
  reg [SUM_W-1:0] shadow_osh;

  reg [SUM_W-1:0] next_gr[0:NUM_GROUPS-1];
  reg [SUM_W-1:0] next_gs[0:NUM_GROUPS-1];
  reg [SUM_W-1:0] next_gh[0:NUM_GROUPS-1];
  reg [SUM_W-1:0] next_qr[0:NUM_QUEUES-1];
  reg [SUM_W-1:0] next_qs[0:NUM_QUEUES-1];
  reg [SUM_W-1:0] next_in[0:NUM_PORTS-1];
  reg [SUM_W-1:0] next_out[0:NUM_PORTS-1];
  reg [SUM_W-1:0] next_us;
  reg [SUM_W-1:0] next_uh;
  reg [SUM_W-1:0] next_osh;

  always @(*) begin
    for (int grp = 0; grp < NUM_GROUPS; grp++) begin
      next_gr[grp] = shadow_gr[grp];
      next_gs[grp] = shadow_gs[grp];
      next_gh[grp] = shadow_gh[grp];
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        next_gr[grp] = next_gr[grp] + take(slot, grp_hit(slot, grp), slot_gr);
        next_gs[grp] = next_gs[grp] + take(slot, grp_hit(slot, grp), slot_gs);
        next_gh[grp] = next_gh[grp] + take(slot, grp_hit(slot, grp), slot_gh);
      end
    end
    for (int que = 0; que < NUM_QUEUES; que++) begin
      next_qr[que] = shadow_qr[que];
      next_qs[que] = shadow_qs[que];
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        next_qr[que] = next_qr[que] + take(slot, que_hit(slot, que), slot_qr);
        next_qs[que] = next_qs[que] + take(slot, que_hit(slot, que), slot_qs);
      end
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      next_in[port]  = shadow_in[port];
      next_out[port] = shadow_out[port];
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        next_in[port]  = next_in[port] + take(slot, in_hit(slot, port), slot_len);
        next_out[port] = next_out[port] + take(slot, out_hit(slot, port), slot_len);
      end
    end
    next_us  = shadow_us;
    next_uh  = shadow_uh;
    next_osh = shadow_osh;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      next_us  = next_us + take(slot, slot_eff[slot], slot_gs);
      next_uh  = next_uh + take(slot, slot_eff[slot], slot_gh);
      next_osh = next_osh + take(slot, slot_eff[slot], slot_qs);
    end
  end

  always @(posedge clk) begin
    for (int grp = 0; grp < NUM_GROUPS; grp++) begin
      shadow_gr[grp] <= rst_n ? next_gr[grp] : {SUM_W{1'b0}};
      shadow_gs[grp] <= rst_n ? next_gs[grp] : {SUM_W{1'b0}};
      shadow_gh[grp] <= rst_n ? next_gh[grp] : {SUM_W{1'b0}};
    end
    for (int que = 0; que < NUM_QUEUES; que++) begin
      shadow_qr[que] <= rst_n ? next_qr[que] : {SUM_W{1'b0}};
      shadow_qs[que] <= rst_n ? next_qs[que] : {SUM_W{1'b0}};
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      shadow_in[port]  <= rst_n ? next_in[port] : {SUM_W{1'b0}};
      shadow_out[port] <= rst_n ? next_out[port] : {SUM_W{1'b0}};
    end
    shadow_us  <= rst_n ? next_us : {SUM_W{1'b0}};
    shadow_uh  <= rst_n ? next_uh : {SUM_W{1'b0}};
    shadow_osh <= rst_n ? next_osh : {SUM_W{1'b0}};
  end

  // every counter equals its shadow
  reg shadows_match;

  always @(*) begin
    shadows_match = wide(acct_in_sh_use) == shadow_us && wide(acct_hr_use) == shadow_uh &&
        wide(acct_out_sh_use) == shadow_osh;
    for (int grp = 0; grp < NUM_GROUPS; grp++) begin
      shadows_match = shadows_match && wide(count_at(acct_g_res_use, grp)) == shadow_gr[grp] &&
          wide(count_at(acct_g_sh_use, grp)) == shadow_gs[grp] &&
          wide(count_at(acct_g_hr_use, grp)) == shadow_gh[grp];
    end
    for (int que = 0; que < NUM_QUEUES; que++) begin
      shadows_match = shadows_match && wide(count_at(acct_q_res_use, que)) == shadow_qr[que] &&
          wide(count_at(acct_q_sh_use, que)) == shadow_qs[que];
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      shadows_match = shadows_match && wide(acct_in_total[CNT_W*port+:CNT_W]) == shadow_in[port] &&
          wide(acct_out_total[CNT_W*port+:CNT_W]) == shadow_out[port];
    end
  end

  // sums of the two views, their port totals and the pools
  reg [SUM_W-1:0] group_cells;
  reg [SUM_W-1:0] queue_cells;
  reg [SUM_W-1:0] in_cells;
  reg [SUM_W-1:0] out_cells;
  reg [SUM_W-1:0] gs_cells;
  reg [SUM_W-1:0] gh_cells;
  reg [SUM_W-1:0] qs_cells;
  reg [SUM_W-1:0] in_port_cells [0:NUM_PORTS-1];
  reg [SUM_W-1:0] out_port_cells[0:NUM_PORTS-1];

  always @(*) begin
    group_cells = {SUM_W{1'b0}};
    queue_cells = {SUM_W{1'b0}};
    in_cells = {SUM_W{1'b0}};
    out_cells = {SUM_W{1'b0}};
    gs_cells = {SUM_W{1'b0}};
    gh_cells = {SUM_W{1'b0}};
    qs_cells = {SUM_W{1'b0}};
    for (int port = 0; port < NUM_PORTS; port++) begin
      in_port_cells[port]  = {SUM_W{1'b0}};
      out_port_cells[port] = {SUM_W{1'b0}};
    end
    for (int grp = 0; grp < NUM_GROUPS; grp++) begin
      group_cells = group_cells + shadow_gr[grp] + shadow_gs[grp] + shadow_gh[grp];
      gs_cells = gs_cells + shadow_gs[grp];
      gh_cells = gh_cells + shadow_gh[grp];
      in_port_cells[grp/NUM_PRIOS] = in_port_cells[grp/NUM_PRIOS] + shadow_gr[grp] +
          shadow_gs[grp] + shadow_gh[grp];
    end
    for (int que = 0; que < NUM_QUEUES; que++) begin
      queue_cells = queue_cells + shadow_qr[que] + shadow_qs[que];
      qs_cells = qs_cells + shadow_qs[que];
      out_port_cells[que/NUM_PRIOS] = out_port_cells[que/NUM_PRIOS] + shadow_qr[que] +
          shadow_qs[que];
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      in_cells  = in_cells + shadow_in[port];
      out_cells = out_cells + shadow_out[port];
    end
  end

  // conservation
  reg ports_equal;

  always @(*) begin
    ports_equal = 1'b1;
    for (int port = 0; port < NUM_PORTS; port++) begin
      ports_equal = ports_equal && in_port_cells[port] == shadow_in[port] &&
          out_port_cells[port] == shadow_out[port];
    end
  end

  wire views_equal = group_cells == queue_cells;
  wire in_totals_equal = in_cells == group_cells;
  wire out_totals_equal = out_cells == queue_cells;
  wire pools_equal = gs_cells == shadow_us && gh_cells == shadow_uh && qs_cells == shadow_osh;
  wire conserved = views_equal && in_totals_equal && out_totals_equal && ports_equal && pools_equal;

  // each slot lands once in every view
  // These per-slot sums let the solver carry the view sums to the next batch.
  reg slots_route;
  reg [SUM_W-1:0] routed;
  reg [SUM_W-1:0] landed;

  always @(*) begin
    slots_route = 1'b1;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      landed = take(slot, slot_eff[slot], slot_len);

      routed = {SUM_W{1'b0}};
      for (int grp = 0; grp < NUM_GROUPS; grp++) begin
        routed = routed + take(slot, grp_hit(slot, grp), slot_gr) +
            take(slot, grp_hit(slot, grp), slot_gs) + take(slot, grp_hit(slot, grp), slot_gh);
      end
      slots_route = slots_route && routed == landed;

      routed = {SUM_W{1'b0}};
      for (int que = 0; que < NUM_QUEUES; que++) begin
        routed = routed + take(slot, que_hit(slot, que), slot_qr) +
            take(slot, que_hit(slot, que), slot_qs);
      end
      slots_route = slots_route && routed == landed;

      routed = {SUM_W{1'b0}};
      for (int port = 0; port < NUM_PORTS; port++) begin
        routed = routed + take(slot, in_hit(slot, port), slot_len);
      end
      slots_route = slots_route && routed == landed;

      routed = {SUM_W{1'b0}};
      for (int port = 0; port < NUM_PORTS; port++) begin
        routed = routed + take(slot, out_hit(slot, port), slot_len);
      end
      slots_route = slots_route && routed == landed;

      routed = {SUM_W{1'b0}};
      for (int grp = 0; grp < NUM_GROUPS; grp++) begin
        routed = routed + take(slot, grp_hit(slot, grp), slot_gs);
      end
      slots_route = slots_route && routed == take(slot, slot_eff[slot], slot_gs);

      routed = {SUM_W{1'b0}};
      for (int grp = 0; grp < NUM_GROUPS; grp++) begin
        routed = routed + take(slot, grp_hit(slot, grp), slot_gh);
      end
      slots_route = slots_route && routed == take(slot, slot_eff[slot], slot_gh);

      routed = {SUM_W{1'b0}};
      for (int que = 0; que < NUM_QUEUES; que++) begin
        routed = routed + take(slot, que_hit(slot, que), slot_qs);
      end
      slots_route = slots_route && routed == take(slot, slot_eff[slot], slot_qs);

      for (int port = 0; port < NUM_PORTS; port++) begin
        routed = {SUM_W{1'b0}};
        for (int prio = 0; prio < NUM_PRIOS; prio++) begin
          routed = routed + take(slot, grp_hit(slot, port * NUM_PRIOS + prio), slot_gr) +
              take(slot, grp_hit(slot, port * NUM_PRIOS + prio), slot_gs) +
              take(slot, grp_hit(slot, port * NUM_PRIOS + prio), slot_gh);
        end
        slots_route = slots_route && routed == take(slot, in_hit(slot, port), slot_len);
        routed = {SUM_W{1'b0}};
        for (int prio = 0; prio < NUM_PRIOS; prio++) begin
          routed = routed + take(slot, que_hit(slot, port * NUM_PRIOS + prio), slot_qr) +
              take(slot, que_hit(slot, port * NUM_PRIOS + prio), slot_qs);
        end
        slots_route = slots_route && routed == take(slot, out_hit(slot, port), slot_len);
      end
    end
  end

  // bounds, every count and the block total at most NUM_CELLS
  reg counts_bounded;

  always @(*) begin
    counts_bounded = group_cells <= CELLS && shadow_us <= CELLS && shadow_uh <= CELLS &&
        shadow_osh <= CELLS;
    for (int grp = 0; grp < NUM_GROUPS; grp++) begin
      counts_bounded = counts_bounded && shadow_gr[grp] <= CELLS && shadow_gs[grp] <= CELLS &&
          shadow_gh[grp] <= CELLS;
    end
    for (int que = 0; que < NUM_QUEUES; que++) begin
      counts_bounded = counts_bounded && shadow_qr[que] <= CELLS && shadow_qs[que] <= CELLS;
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      counts_bounded = counts_bounded && shadow_in[port] <= CELLS && shadow_out[port] <= CELLS;
    end
  end

  // returns of the batch in S3 against the counts left by the batches before it
  reg returns_covered;

  always @(*) begin
    returns_covered = 1'b1;
    for (int grp = 0; grp < NUM_GROUPS; grp++) begin
      returns_covered = returns_covered && -take(2, grp_hit(2, grp), slot_gr) - take(
          3, grp_hit(3, grp), slot_gr) <= shadow_gr[grp] && -take(2, grp_hit(2, grp), slot_gs) -
          take(3, grp_hit(3, grp), slot_gs) <= shadow_gs[grp] &&
          -take(2, grp_hit(2, grp), slot_gh) - take(3, grp_hit(3, grp), slot_gh) <= shadow_gh[grp];
    end
    for (int que = 0; que < NUM_QUEUES; que++) begin
      returns_covered = returns_covered && -take(2, que_hit(2, que), slot_qr) -
          take(3, que_hit(3, que), slot_qr) <= shadow_qr[que] &&
          -take(2, que_hit(2, que), slot_qs) - take(3, que_hit(3, que), slot_qs) <= shadow_qs[que];
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      returns_covered = returns_covered && -take(2, in_hit(2, port), slot_len) - take(
          3, in_hit(3, port), slot_len) <= shadow_in[port] && -take(2, out_hit(2, port), slot_len) -
          take(3, out_hit(3, port), slot_len) <= shadow_out[port];
    end
    returns_covered = returns_covered &&
        -take(2, slot_eff[2], slot_gs) - take(3, slot_eff[3], slot_gs) <= shadow_us &&
        -take(2, slot_eff[2], slot_gh) - take(3, slot_eff[3], slot_gh) <= shadow_uh &&
        -take(2, slot_eff[2], slot_qs) - take(3, slot_eff[3], slot_qs) <= shadow_osh;
  end

  // charges of the batch in S3 against the limits it read
  reg charges_limited;

  always @(*) begin
    charges_limited = next_us <= larger(shadow_us, wide(shared_size_at(CFG_LAG))) &&
        next_uh <= larger(shadow_uh, wide(hdrm_size_at(CFG_LAG)));
    for (int grp = 0; grp < NUM_GROUPS; grp++) begin
      charges_limited = charges_limited &&
          next_gr[grp] <= larger(shadow_gr[grp], wide(grp_reserve_at(CFG_LAG, grp))) &&
          next_gh[grp] <= larger(shadow_gh[grp], wide(grp_hdrm_limit_at(CFG_LAG, grp)));
    end
    for (int que = 0; que < NUM_QUEUES; que++) begin
      charges_limited = charges_limited &&
          next_qr[que] <= larger(shadow_qr[que], wide(que_reserve_at(CFG_LAG, que)));
    end
  end

  // guarantee of the enqueue decision, assumed here: an admitted request is live, its parts fill
  // both views, and its charges fit the limits its batch read against the counts it saw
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
  reg enq_charges_fit;
  reg [SUM_W-1:0] charged;

  always @(*) begin
    enq_split_kept = 1'b1;
    for (int lane = 0; lane < 2; lane++) begin
      enq_split_kept = enq_split_kept && (!enq_admit_s2[lane] || (enq_live_s2[lane] &&
          enq_reason_s2[REASON_W*lane+:REASON_W] == RSN_ADMIT &&
          {1'b0, enq_gr_s2[LEN_W*lane+:LEN_W]} + {1'b0, enq_gs_s2[LEN_W*lane+:LEN_W]} +
          {1'b0, enq_gh_s2[LEN_W*lane+:LEN_W]} == {1'b0, enq_part_len_s2[LEN_W*lane+:LEN_W]} &&
          {1'b0, enq_qr_s2[LEN_W*lane+:LEN_W]} + {1'b0, enq_qs_s2[LEN_W*lane+:LEN_W]} ==
          {1'b0, enq_part_len_s2[LEN_W*lane+:LEN_W]}));
    end

    charged = wide(acct_in_sh_use) + take(0, slot_eff[0], slot_gs) + take(1, slot_eff[1], slot_gs);
    enq_charges_fit = charged <= larger(wide(acct_in_sh_use), wide(shared_size_at(CFG_LAG)));
    charged = wide(acct_hr_use) + take(0, slot_eff[0], slot_gh) + take(1, slot_eff[1], slot_gh);
    enq_charges_fit = enq_charges_fit &&
        charged <= larger(wide(acct_hr_use), wide(hdrm_size_at(CFG_LAG)));
    for (int grp = 0; grp < NUM_GROUPS; grp++) begin
      charged = wide(count_at(acct_g_res_use, grp)) + take(0, grp_hit(0, grp), slot_gr) +
          take(1, grp_hit(1, grp), slot_gr);
      enq_charges_fit = enq_charges_fit && charged <=
          larger(wide(count_at(acct_g_res_use, grp)), wide(grp_reserve_at(CFG_LAG, grp)));
      charged = wide(count_at(acct_g_hr_use, grp)) + take(0, grp_hit(0, grp), slot_gh) +
          take(1, grp_hit(1, grp), slot_gh);
      enq_charges_fit = enq_charges_fit && charged <=
          larger(wide(count_at(acct_g_hr_use, grp)), wide(grp_hdrm_limit_at(CFG_LAG, grp)));
    end
    for (int que = 0; que < NUM_QUEUES; que++) begin
      charged = wide(count_at(acct_q_res_use, que)) + take(0, que_hit(0, que), slot_qr) +
          take(1, que_hit(1, que), slot_qr);
      enq_charges_fit = enq_charges_fit && charged <=
          larger(wide(count_at(acct_q_res_use, que)), wide(que_reserve_at(CFG_LAG, que)));
    end
  end

  always @(*) begin
    assume (enq_split_kept);
    if (started && rst_n) begin
      assume (enq_charges_fit);
    end
  end

  // configuration rule, ingress half, with every limit held while a batch may still use it.
  // The next ingress total is compared with it one term at a time.
  reg [SUM_W-1:0] rule_cells;
  reg [SUM_W-1:0] next_cells;
  reg rule_covers_next;

  always @(*) begin
    rule_cells = larger(wide(held_shared_size), shadow_us);
    next_cells = next_us;
    rule_covers_next = next_cells <= rule_cells;
    rule_cells = rule_cells + larger(wide(held_hdrm_size), shadow_uh);
    next_cells = next_cells + next_uh;
    rule_covers_next = rule_covers_next && next_cells <= rule_cells;
    for (int grp = 0; grp < NUM_GROUPS; grp++) begin
      rule_cells = rule_cells + larger(wide(held_grp_reserve[CNT_W*grp+:CNT_W]), shadow_gr[grp]);
      next_cells = next_cells + next_gr[grp];
      rule_covers_next = rule_covers_next && next_cells <= rule_cells;
    end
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

  wire pipeline_consistent = stage1_consistent && stage2_consistent && stage3_consistent &&
      contracts_in_domain;
  wire checks_pass = shadows_match && conserved && slots_route && counts_bounded &&
      returns_covered && pipeline_consistent && charges_limited && rule_covers_next;

  wire rule_kept = rule_cells <= CELLS;

  always @(*) begin
    if (started && checks_pass) begin
      assume (rule_kept);
    end
  end

  always @(*) begin
    if (rst_n) begin
      // counters follow their lanes
      assert (shadows_match);
      assert (slots_route);

      // cells conserved
      assert (views_equal);
      assert (in_totals_equal);
      assert (out_totals_equal);
      assert (ports_equal);
      assert (pools_equal);

      // no count past NUM_CELLS
      assert (counts_bounded);

      // no return larger than its count, and nothing moved by a rejected request
      assert (returns_covered);
      assert (verdicts_match);

      // pipeline registers agree with the counters
      assert (stage1_consistent);
      assert (stage2_consistent);
      assert (stage3_consistent);
      assert (contracts_in_domain);

      // no charge past a limit, so the rule bounds the next total
      // A batch reaches S3 only after the limit history has filled, so no guard is needed.
      assert (charges_limited);
      assert (rule_covers_next);
    end
  end

endmodule
