module bv_commit_bmc_formal (
    clk,
    rst_n,
    cfg_shared_size,
    cfg_hdrm_size,
    cfg_gprof_reserve,
    cfg_gprof_hdrm_limit,
    cfg_qprof_reserve,
    cfg_gsel,
    cfg_qsel
);

  localparam NUM_PORTS = 2;
  localparam NUM_PRIOS = 2;
  localparam NUM_CELLS = 32;

  // counter kind whose returns are checked, GR, GS, GH, QR or QS, the contract window of the
  // release decision (5), or all of them
  parameter KIND = -1;

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_widths.vh"
  /* verilator lint_on UNUSEDPARAM */

  // a batch in S3 read its configuration this many cycles ago
  localparam CFG_LAG = 3;
  localparam SUM_W = CNT_W + 6;
  localparam [SUM_W-1:0] CELLS = NUM_CELLS;

  input wire clk;
  input wire rst_n;
  input wire [CNT_W-1:0] cfg_shared_size;
  input wire [CNT_W-1:0] cfg_hdrm_size;
  input wire [NUM_GPROF*CNT_W-1:0] cfg_gprof_reserve;
  input wire [NUM_GPROF*CNT_W-1:0] cfg_gprof_hdrm_limit;
  input wire [NUM_QPROF*CNT_W-1:0] cfg_qprof_reserve;
  input wire [NUM_GROUPS*PROF_SEL_W-1:0] cfg_gsel;
  input wire [NUM_QUEUES*PROF_SEL_W-1:0] cfg_qsel;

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

  // requests and the other configuration fields are left open and driven freely
  bv_commit #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PRIOS(NUM_PRIOS),
      .NUM_CELLS(NUM_CELLS)
  ) u_commit (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_shared_size  (cfg_shared_size),
      .cfg_hdrm_size    (cfg_hdrm_size),
      .cfg_gprof_reserve(cfg_gprof_reserve),
      .cfg_gprof_hdrm_limit(cfg_gprof_hdrm_limit),
      .cfg_qprof_reserve(cfg_qprof_reserve),
      .cfg_gsel         (cfg_gsel),
      .cfg_qsel         (cfg_qsel),
      .acct_g_res_use   (acct_g_res_use),
      .acct_g_sh_use    (acct_g_sh_use),
      .acct_g_hr_use    (acct_g_hr_use),
      .acct_q_res_use   (acct_q_res_use),
      .acct_q_sh_use    (acct_q_sh_use),
      .acct_in_total    (acct_in_total),
      .acct_out_total   (acct_out_total),
      .acct_in_sh_use   (acct_in_sh_use),
      .acct_out_sh_use  (acct_out_sh_use),
      .acct_hr_use      (acct_hr_use)
  );

  // reset in the first cycle only
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    assume (rst_n == started);
  end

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

  // limits of the active set, and the same limits one to CFG_LAG cycles ago
  reg [NUM_GROUPS*CNT_W-1:0] grp_reserve;
  reg [NUM_GROUPS*CNT_W-1:0] grp_hdrm_limit;
  reg [NUM_QUEUES*CNT_W-1:0] que_reserve;

  always @(*) begin
    for (int grp = 0; grp < NUM_GROUPS; grp++) begin
      grp_reserve[CNT_W*grp+:CNT_W] =
          cfg_gprof_reserve[CNT_W*cfg_gsel[PROF_SEL_W*grp+:PROF_SEL_W]+:CNT_W];
      grp_hdrm_limit[CNT_W*grp+:CNT_W] =
          cfg_gprof_hdrm_limit[CNT_W*cfg_gsel[PROF_SEL_W*grp+:PROF_SEL_W]+:CNT_W];
    end
    for (int que = 0; que < NUM_QUEUES; que++) begin
      que_reserve[CNT_W*que+:CNT_W] =
          cfg_qprof_reserve[CNT_W*cfg_qsel[PROF_SEL_W*que+:PROF_SEL_W]+:CNT_W];
    end
  end

  reg [CFG_LAG*CNT_W-1:0] past_shared_size;
  reg [CFG_LAG*CNT_W-1:0] past_hdrm_size;
  reg [CFG_LAG*NUM_GROUPS*CNT_W-1:0] past_grp_reserve;
  reg [CFG_LAG*NUM_GROUPS*CNT_W-1:0] past_grp_hdrm_limit;
  reg [CFG_LAG*NUM_QUEUES*CNT_W-1:0] past_que_reserve;

  always @(posedge clk) begin
    past_shared_size <= {past_shared_size[0+:(CFG_LAG-1)*CNT_W], cfg_shared_size};
    past_hdrm_size <= {past_hdrm_size[0+:(CFG_LAG-1)*CNT_W], cfg_hdrm_size};
    past_grp_reserve <= {past_grp_reserve[0+:(CFG_LAG-1)*NUM_GROUPS*CNT_W], grp_reserve};
    past_grp_hdrm_limit <= {past_grp_hdrm_limit[0+:(CFG_LAG-1)*NUM_GROUPS*CNT_W], grp_hdrm_limit};
    past_que_reserve <= {past_que_reserve[0+:(CFG_LAG-1)*NUM_QUEUES*CNT_W], que_reserve};
  end

  reg [SUM_W-1:0] held_shared_size;
  reg [SUM_W-1:0] held_hdrm_size;
  reg [NUM_GROUPS*SUM_W-1:0] held_grp_reserve;

  always @(*) begin
    held_shared_size = wide(cfg_shared_size);
    held_hdrm_size = wide(cfg_hdrm_size);
    for (int grp = 0; grp < NUM_GROUPS; grp++) begin
      held_grp_reserve[SUM_W*grp+:SUM_W] = wide(grp_reserve[CNT_W*grp+:CNT_W]);
    end
    for (int age = 1; age <= CFG_LAG; age++) begin
      held_shared_size = larger(held_shared_size, wide(past_shared_size[CNT_W*(age-1)+:CNT_W]));
      held_hdrm_size = larger(held_hdrm_size, wide(past_hdrm_size[CNT_W*(age-1)+:CNT_W]));
      for (int grp = 0; grp < NUM_GROUPS; grp++) begin
        held_grp_reserve[SUM_W*grp+:SUM_W] = larger(held_grp_reserve[SUM_W*grp+:SUM_W],
            wide(past_grp_reserve[NUM_GROUPS*CNT_W*(age-1)+CNT_W*grp+:CNT_W]));
      end
    end
  end

  // configuration rule, ingress half, on the counts of the bank
  reg [SUM_W-1:0] rule_cells;

  always @(*) begin
    rule_cells = larger(held_shared_size, wide(acct_in_sh_use)) +
        larger(held_hdrm_size, wide(acct_hr_use));
    for (int grp = 0; grp < NUM_GROUPS; grp++) begin
      rule_cells = rule_cells +
          larger(held_grp_reserve[SUM_W*grp+:SUM_W], wide(acct_g_res_use[CNT_W*grp+:CNT_W]));
    end
  end

  // bv_adm_enq is cut and its outputs are bound only by the two halves of its guarantee,
  // both proven by bv_commit_enq
  wire [1:0] enq_admit_s2 = u_commit.u_adm.u_enq.enq_admit_s2;
  wire [1:0] enq_live_s2 = u_commit.u_adm.u_enq.enq_live_s2;
  wire [2*REASON_W-1:0] enq_reason_s2 = u_commit.u_adm.u_enq.enq_reason_s2;
  wire [2*LEN_W-1:0] enq_len_s2 = u_commit.u_adm.u_enq.enq_len_s2;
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
          {2'b00, enq_gh_s2[LEN_W*lane+:LEN_W]} == {2'b00, enq_len_s2[LEN_W*lane+:LEN_W]} &&
          {2'b00, enq_qr_s2[LEN_W*lane+:LEN_W]} + {2'b00, enq_qs_s2[LEN_W*lane+:LEN_W]} ==
          {2'b00, enq_len_s2[LEN_W*lane+:LEN_W]}));
    end
  end

  wire [4:0] kind_fits;

  bv_commit_enq_charge #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PRIOS(NUM_PRIOS),
      .NUM_CELLS(NUM_CELLS)
  ) u_charge (
      .adm_enq_eff_s3   (u_commit.adm_enq_eff_s3),
      .adm_enq_grp_s3   (u_commit.adm_enq_grp_s3),
      .adm_enq_que_s3   (u_commit.adm_enq_que_s3),
      .adm_enq_gr_s3    (u_commit.adm_enq_gr_s3),
      .adm_enq_gs_s3    (u_commit.adm_enq_gs_s3),
      .adm_enq_gh_s3    (u_commit.adm_enq_gh_s3),
      .adm_enq_qr_s3    (u_commit.adm_enq_qr_s3),
      .acct_g_res_use   (acct_g_res_use),
      .acct_g_hr_use    (acct_g_hr_use),
      .acct_q_res_use   (acct_q_res_use),
      .acct_in_sh_use   (acct_in_sh_use),
      .acct_hr_use      (acct_hr_use),
      .limit_shared_size(past_shared_size[CNT_W*(CFG_LAG-1)+:CNT_W]),
      .limit_hdrm_size  (past_hdrm_size[CNT_W*(CFG_LAG-1)+:CNT_W]),
      .limit_grp_reserve(past_grp_reserve[NUM_GROUPS*CNT_W*(CFG_LAG-1)+:NUM_GROUPS*CNT_W]),
      .limit_grp_hdrm   (past_grp_hdrm_limit[NUM_GROUPS*CNT_W*(CFG_LAG-1)+:NUM_GROUPS*CNT_W]),
      .limit_que_reserve(past_que_reserve[NUM_QUEUES*CNT_W*(CFG_LAG-1)+:NUM_QUEUES*CNT_W]),
      .kind_fits        (kind_fits)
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

  // the returns term of the batch contract, for the batch in S3
  wire unused_split;
  wire returns_covered;
  wire next_within;

  bv_acct_update_contract #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PRIOS(NUM_PRIOS),
      .NUM_CELLS(NUM_CELLS)
  ) u_update_contract (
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
      .batch_split        (unused_split),
      .returns_covered    (returns_covered),
      .next_within        (next_within)
  );

  // returns of the batch in S3 that hit one counter, against its count
  reg [4:0] kind_covered;
  reg [6:0] returned;

  always @(*) begin
    kind_covered = 5'b11111;
    for (int grp = 0; grp < NUM_GROUPS; grp++) begin
      for (int kind = 0; kind < 3; kind++) begin
        returned = 7'd0;
        for (int lane = 0; lane < 2; lane++) begin
          if (u_commit.adm_rel_eff_s3[lane] &&
              u_commit.adm_rel_grp_s3[GIDX_W*lane+:GIDX_W] == grp) begin
            returned = returned + (kind == 0 ? u_commit.adm_rel_gr_s3[LEN_W*lane+:LEN_W] :
                kind == 1 ? u_commit.adm_rel_gs_s3[LEN_W*lane+:LEN_W] :
                u_commit.adm_rel_gh_s3[LEN_W*lane+:LEN_W]);
          end
        end
        kind_covered[kind] = kind_covered[kind] && returned <= (kind == 0 ?
            acct_g_res_use[CNT_W*grp+:CNT_W] : kind == 1 ? acct_g_sh_use[CNT_W*grp+:CNT_W] :
            acct_g_hr_use[CNT_W*grp+:CNT_W]);
      end
    end
    for (int que = 0; que < NUM_QUEUES; que++) begin
      for (int kind = 3; kind < 5; kind++) begin
        returned = 7'd0;
        for (int lane = 0; lane < 2; lane++) begin
          if (u_commit.adm_rel_eff_s3[lane] &&
              u_commit.adm_rel_que_s3[QIDX_W*lane+:QIDX_W] == que) begin
            returned = returned + (kind == 3 ? u_commit.adm_rel_qr_s3[LEN_W*lane+:LEN_W] :
                u_commit.adm_rel_qs_s3[LEN_W*lane+:LEN_W]);
          end
        end
        kind_covered[kind] = kind_covered[kind] && returned <= (kind == 3 ?
            acct_q_res_use[CNT_W*que+:CNT_W] : acct_q_sh_use[CNT_W*que+:CNT_W]);
      end
    end
  end

  // no counter wrapped under the batch of the cycle before
  reg within_before = 1'b1;

  always @(posedge clk) begin
    within_before <= next_within;
  end

  // The charge half and the bound of a cycle rest on the bounds and returns of the cycles
  // before, so the first cycle whose returns fail still meets both.
  always @(*) begin
    assume (enq_split_kept);
    assume (within_before);
    if (started) begin
      assume (rule_cells <= CELLS);
      assume (&kind_fits);
    end
    if (KIND < 0) begin
      assert (returns_covered);
      assert (u_rls_contract.in_domain);
    end else if (KIND == 5) begin
      assert (u_rls_contract.in_domain);
    end else begin
      assert (kind_covered[KIND]);
    end
  end

endmodule
