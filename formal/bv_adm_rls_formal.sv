module bv_adm_rls_formal (
    rel_len_s2,
    rel_live_s2,
    rel_cnt_gt_s2,
    rel_cnt_gh_s2,
    rel_cnt_gs_s2,
    rel_cnt_qt_s2,
    rel_cnt_qs_s2,
    rel_grp_match_s2,
    rel_que_match_s2,
    rel_same_grp_s2,
    rel_same_que_s2,
    prev_enq_eff,
    prev_enq_len,
    prev_enq_gs,
    prev_enq_gh,
    prev_enq_qs,
    prev_rel_eff,
    prev_rel_len,
    prev_rel_gs,
    prev_rel_gh,
    prev_rel_qs
);

  localparam NUM_PORTS = 2;
  localparam NUM_PRIOS = 2;
  localparam NUM_CELLS = 32;
  localparam ROOM_W = 13;
  localparam PART_W = 7;

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_widths.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [2*LEN_W-1:0] rel_len_s2;
  input wire [2-1:0] rel_live_s2;
  input wire [2*ROOM_W-1:0] rel_cnt_gt_s2;
  input wire [2*ROOM_W-1:0] rel_cnt_gh_s2;
  input wire [2*ROOM_W-1:0] rel_cnt_gs_s2;
  input wire [2*ROOM_W-1:0] rel_cnt_qt_s2;
  input wire [2*ROOM_W-1:0] rel_cnt_qs_s2;
  input wire [8-1:0] rel_grp_match_s2;
  input wire [8-1:0] rel_que_match_s2;
  input wire rel_same_grp_s2;
  input wire rel_same_que_s2;
  input wire [2-1:0] prev_enq_eff;
  input wire [2*LEN_W-1:0] prev_enq_len;
  input wire [2*LEN_W-1:0] prev_enq_gs;
  input wire [2*LEN_W-1:0] prev_enq_gh;
  input wire [2*LEN_W-1:0] prev_enq_qs;
  input wire [2-1:0] prev_rel_eff;
  input wire [2*LEN_W-1:0] prev_rel_len;
  input wire [2*LEN_W-1:0] prev_rel_gs;
  input wire [2*LEN_W-1:0] prev_rel_gh;
  input wire [2*LEN_W-1:0] prev_rel_qs;

  wire [PART_W-1:0] rel_len_pair_s2 = {1'b0, rel_len_s2[0+:LEN_W]} +
      {1'b0, rel_len_s2[LEN_W+:LEN_W]};

  wire [1:0] rel_fine_s2;
  wire [1:0] rel_count_err_s2;
  wire [2*LEN_W-1:0] rel_gr_s2;
  wire [2*LEN_W-1:0] rel_gs_s2;
  wire [2*LEN_W-1:0] rel_gh_s2;
  wire [2*LEN_W-1:0] rel_qr_s2;
  wire [2*LEN_W-1:0] rel_qs_s2;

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
      .prev_enq_eff    (prev_enq_eff),
      .prev_enq_len    (prev_enq_len),
      .prev_enq_gs     (prev_enq_gs),
      .prev_enq_gh     (prev_enq_gh),
      .prev_enq_qs     (prev_enq_qs),
      .prev_rel_eff    (prev_rel_eff),
      .prev_rel_len    (prev_rel_len),
      .prev_rel_gs     (prev_rel_gs),
      .prev_rel_gh     (prev_rel_gh),
      .prev_rel_qs     (prev_rel_qs),
      .rel_fine_s2     (rel_fine_s2),
      .rel_count_err_s2(rel_count_err_s2),
      .rel_gr_s2       (rel_gr_s2),
      .rel_gs_s2       (rel_gs_s2),
      .rel_gh_s2       (rel_gh_s2),
      .rel_qr_s2       (rel_qr_s2),
      .rel_qs_s2       (rel_qs_s2)
  );

  bv_adm_rls_contract #(
      .ROOM_W(ROOM_W),
      .PART_W(PART_W),
      .ASSUME(0)
  ) u_contract (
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
      .prev_enq_eff    (prev_enq_eff),
      .prev_enq_len    (prev_enq_len),
      .prev_enq_gs     (prev_enq_gs),
      .prev_enq_gh     (prev_enq_gh),
      .prev_enq_qs     (prev_enq_qs),
      .prev_rel_eff    (prev_rel_eff),
      .prev_rel_len    (prev_rel_len),
      .prev_rel_gs     (prev_rel_gs),
      .prev_rel_gh     (prev_rel_gh),
      .prev_rel_qs     (prev_rel_qs),
      .rel_fine_s2     (rel_fine_s2),
      .rel_count_err_s2(rel_count_err_s2),
      .rel_gr_s2       (rel_gr_s2),
      .rel_gs_s2       (rel_gs_s2),
      .rel_gh_s2       (rel_gh_s2),
      .rel_qr_s2       (rel_qr_s2),
      .rel_qs_s2       (rel_qs_s2)
  );

  // leaf blocks are cut and replaced by their proven contracts
  genvar fwd_lane;

  generate
    for (fwd_lane = 0; fwd_lane < 2; fwd_lane = fwd_lane + 1) begin : g_fwd
      bv_adm_fwd_contract #(
          .ROOM_W(ROOM_W),
          .ASSUME(1)
      ) u_gt (
          .base (u_rls.g_count[fwd_lane].u_fwd_gt.base),
          .add0 (u_rls.g_count[fwd_lane].u_fwd_gt.add0),
          .add1 (u_rls.g_count[fwd_lane].u_fwd_gt.add1),
          .sub0 (u_rls.g_count[fwd_lane].u_fwd_gt.sub0),
          .sub1 (u_rls.g_count[fwd_lane].u_fwd_gt.sub1),
          .sum  (u_rls.g_count[fwd_lane].u_fwd_gt.sum),
          .carry(u_rls.g_count[fwd_lane].u_fwd_gt.carry)
      );

      bv_adm_fwd_contract #(
          .ROOM_W(ROOM_W),
          .ASSUME(1)
      ) u_gh (
          .base (u_rls.g_count[fwd_lane].u_fwd_gh.base),
          .add0 (u_rls.g_count[fwd_lane].u_fwd_gh.add0),
          .add1 (u_rls.g_count[fwd_lane].u_fwd_gh.add1),
          .sub0 (u_rls.g_count[fwd_lane].u_fwd_gh.sub0),
          .sub1 (u_rls.g_count[fwd_lane].u_fwd_gh.sub1),
          .sum  (u_rls.g_count[fwd_lane].u_fwd_gh.sum),
          .carry(u_rls.g_count[fwd_lane].u_fwd_gh.carry)
      );

      bv_adm_fwd_contract #(
          .ROOM_W(ROOM_W),
          .ASSUME(1)
      ) u_gs (
          .base (u_rls.g_count[fwd_lane].u_fwd_gs.base),
          .add0 (u_rls.g_count[fwd_lane].u_fwd_gs.add0),
          .add1 (u_rls.g_count[fwd_lane].u_fwd_gs.add1),
          .sub0 (u_rls.g_count[fwd_lane].u_fwd_gs.sub0),
          .sub1 (u_rls.g_count[fwd_lane].u_fwd_gs.sub1),
          .sum  (u_rls.g_count[fwd_lane].u_fwd_gs.sum),
          .carry(u_rls.g_count[fwd_lane].u_fwd_gs.carry)
      );

      bv_adm_fwd_contract #(
          .ROOM_W(ROOM_W),
          .ASSUME(1)
      ) u_qt (
          .base (u_rls.g_count[fwd_lane].u_fwd_qt.base),
          .add0 (u_rls.g_count[fwd_lane].u_fwd_qt.add0),
          .add1 (u_rls.g_count[fwd_lane].u_fwd_qt.add1),
          .sub0 (u_rls.g_count[fwd_lane].u_fwd_qt.sub0),
          .sub1 (u_rls.g_count[fwd_lane].u_fwd_qt.sub1),
          .sum  (u_rls.g_count[fwd_lane].u_fwd_qt.sum),
          .carry(u_rls.g_count[fwd_lane].u_fwd_qt.carry)
      );

      bv_adm_fwd_contract #(
          .ROOM_W(ROOM_W),
          .ASSUME(1)
      ) u_qs (
          .base (u_rls.g_count[fwd_lane].u_fwd_qs.base),
          .add0 (u_rls.g_count[fwd_lane].u_fwd_qs.add0),
          .add1 (u_rls.g_count[fwd_lane].u_fwd_qs.add1),
          .sub0 (u_rls.g_count[fwd_lane].u_fwd_qs.sub0),
          .sub1 (u_rls.g_count[fwd_lane].u_fwd_qs.sub1),
          .sum  (u_rls.g_count[fwd_lane].u_fwd_qs.sum),
          .carry(u_rls.g_count[fwd_lane].u_fwd_qs.carry)
      );

    end
  endgenerate

  bv_adm_ret_contract #(
      .ROOM_W(ROOM_W),
      .PART_W(PART_W),
      .ASSUME(1)
  ) u_ret0 (
      .len         (u_rls.u_ret0.len),
      .cnt_gt_sum  (u_rls.u_ret0.cnt_gt_sum),
      .cnt_gt_carry(u_rls.u_ret0.cnt_gt_carry),
      .cnt_gh_sum  (u_rls.u_ret0.cnt_gh_sum),
      .cnt_gh_carry(u_rls.u_ret0.cnt_gh_carry),
      .cnt_gs_sum  (u_rls.u_ret0.cnt_gs_sum),
      .cnt_gs_carry(u_rls.u_ret0.cnt_gs_carry),
      .cnt_qt_sum  (u_rls.u_ret0.cnt_qt_sum),
      .cnt_qt_carry(u_rls.u_ret0.cnt_qt_carry),
      .cnt_qs_sum  (u_rls.u_ret0.cnt_qs_sum),
      .cnt_qs_carry(u_rls.u_ret0.cnt_qs_carry),
      .grp_ok      (u_rls.u_ret0.grp_ok),
      .que_ok      (u_rls.u_ret0.que_ok),
      .part_gr     (u_rls.u_ret0.part_gr),
      .part_gs     (u_rls.u_ret0.part_gs),
      .part_gh     (u_rls.u_ret0.part_gh),
      .part_qr     (u_rls.u_ret0.part_qr),
      .part_qs     (u_rls.u_ret0.part_qs)
  );

  bv_adm_ret_contract #(
      .ROOM_W(ROOM_W),
      .PART_W(PART_W),
      .ASSUME(1)
  ) u_ret_pair (
      .len         (u_rls.u_ret_pair.len),
      .cnt_gt_sum  (u_rls.u_ret_pair.cnt_gt_sum),
      .cnt_gt_carry(u_rls.u_ret_pair.cnt_gt_carry),
      .cnt_gh_sum  (u_rls.u_ret_pair.cnt_gh_sum),
      .cnt_gh_carry(u_rls.u_ret_pair.cnt_gh_carry),
      .cnt_gs_sum  (u_rls.u_ret_pair.cnt_gs_sum),
      .cnt_gs_carry(u_rls.u_ret_pair.cnt_gs_carry),
      .cnt_qt_sum  (u_rls.u_ret_pair.cnt_qt_sum),
      .cnt_qt_carry(u_rls.u_ret_pair.cnt_qt_carry),
      .cnt_qs_sum  (u_rls.u_ret_pair.cnt_qs_sum),
      .cnt_qs_carry(u_rls.u_ret_pair.cnt_qs_carry),
      .grp_ok      (u_rls.u_ret_pair.grp_ok),
      .que_ok      (u_rls.u_ret_pair.que_ok),
      .part_gr     (u_rls.u_ret_pair.part_gr),
      .part_gs     (u_rls.u_ret_pair.part_gs),
      .part_gh     (u_rls.u_ret_pair.part_gh),
      .part_qr     (u_rls.u_ret_pair.part_qr),
      .part_qs     (u_rls.u_ret_pair.part_qs)
  );

  bv_adm_ret_contract #(
      .ROOM_W(ROOM_W),
      .PART_W(PART_W),
      .ASSUME(1)
  ) u_ret1 (
      .len         (u_rls.u_ret1.len),
      .cnt_gt_sum  (u_rls.u_ret1.cnt_gt_sum),
      .cnt_gt_carry(u_rls.u_ret1.cnt_gt_carry),
      .cnt_gh_sum  (u_rls.u_ret1.cnt_gh_sum),
      .cnt_gh_carry(u_rls.u_ret1.cnt_gh_carry),
      .cnt_gs_sum  (u_rls.u_ret1.cnt_gs_sum),
      .cnt_gs_carry(u_rls.u_ret1.cnt_gs_carry),
      .cnt_qt_sum  (u_rls.u_ret1.cnt_qt_sum),
      .cnt_qt_carry(u_rls.u_ret1.cnt_qt_carry),
      .cnt_qs_sum  (u_rls.u_ret1.cnt_qs_sum),
      .cnt_qs_carry(u_rls.u_ret1.cnt_qs_carry),
      .grp_ok      (u_rls.u_ret1.grp_ok),
      .que_ok      (u_rls.u_ret1.que_ok),
      .part_gr     (u_rls.u_ret1.part_gr),
      .part_gs     (u_rls.u_ret1.part_gs),
      .part_gh     (u_rls.u_ret1.part_gh),
      .part_qr     (u_rls.u_ret1.part_qr),
      .part_qs     (u_rls.u_ret1.part_qs)
  );

endmodule
