`ifndef ENQ_TERM
`define ENQ_TERM -1
`endif

module bv_adm_enq_formal (
    enq_len_s2,
    enq_len_pair_s2,
    enq_live_s2,
    enq_lossless_s2,
    enq_room_gr_s2,
    enq_room_gs_s2,
    enq_room_gh_s2,
    enq_room_qr_s2,
    enq_room_qs_s2,
    pool_room_us_s2,
    pool_room_uh_s2,
    enq_grp_match_s2,
    enq_que_match_s2,
    enq_same_grp_s2,
    enq_same_que_s2,
    prev_enq_eff,
    prev_enq_gr,
    prev_enq_gs,
    prev_enq_gh,
    prev_enq_qr,
    prev_enq_qs,
    prev_rel_eff,
    prev_rel_gr,
    prev_rel_gs,
    prev_rel_gh,
    prev_rel_qr,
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

  input wire [2*LEN_W-1:0] enq_len_s2;
  input wire [PART_W-1:0] enq_len_pair_s2;
  input wire [1:0] enq_live_s2;
  input wire [1:0] enq_lossless_s2;
  input wire [2*ROOM_W-1:0] enq_room_gr_s2;
  input wire [2*ROOM_W-1:0] enq_room_gs_s2;
  input wire [2*ROOM_W-1:0] enq_room_gh_s2;
  input wire [2*ROOM_W-1:0] enq_room_qr_s2;
  input wire [2*ROOM_W-1:0] enq_room_qs_s2;
  input wire [ROOM_W-1:0] pool_room_us_s2;
  input wire [ROOM_W-1:0] pool_room_uh_s2;
  input wire [7:0] enq_grp_match_s2;
  input wire [7:0] enq_que_match_s2;
  input wire enq_same_grp_s2;
  input wire enq_same_que_s2;
  input wire [1:0] prev_enq_eff;
  input wire [2*LEN_W-1:0] prev_enq_gr;
  input wire [2*LEN_W-1:0] prev_enq_gs;
  input wire [2*LEN_W-1:0] prev_enq_gh;
  input wire [2*LEN_W-1:0] prev_enq_qr;
  input wire [2*LEN_W-1:0] prev_enq_qs;
  input wire [1:0] prev_rel_eff;
  input wire [2*LEN_W-1:0] prev_rel_gr;
  input wire [2*LEN_W-1:0] prev_rel_gs;
  input wire [2*LEN_W-1:0] prev_rel_gh;
  input wire [2*LEN_W-1:0] prev_rel_qr;
  input wire [2*LEN_W-1:0] prev_rel_qs;

  wire [1:0] enq_admit_s2;
  wire [2*REASON_W-1:0] enq_reason_s2;
  wire [2*LEN_W-1:0] enq_gr_s2;
  wire [2*LEN_W-1:0] enq_gs_s2;
  wire [2*LEN_W-1:0] enq_gh_s2;
  wire [2*LEN_W-1:0] enq_qr_s2;
  wire [2*LEN_W-1:0] enq_qs_s2;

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
      .prev_enq_eff    (prev_enq_eff),
      .prev_enq_gr     (prev_enq_gr),
      .prev_enq_gs     (prev_enq_gs),
      .prev_enq_gh     (prev_enq_gh),
      .prev_enq_qr     (prev_enq_qr),
      .prev_enq_qs     (prev_enq_qs),
      .prev_rel_eff    (prev_rel_eff),
      .prev_rel_gr     (prev_rel_gr),
      .prev_rel_gs     (prev_rel_gs),
      .prev_rel_gh     (prev_rel_gh),
      .prev_rel_qr     (prev_rel_qr),
      .prev_rel_qs     (prev_rel_qs),
      .enq_admit_s2    (enq_admit_s2),
      .enq_reason_s2   (enq_reason_s2),
      .enq_gr_s2       (enq_gr_s2),
      .enq_gs_s2       (enq_gs_s2),
      .enq_gh_s2       (enq_gh_s2),
      .enq_qr_s2       (enq_qr_s2),
      .enq_qs_s2       (enq_qs_s2)
  );

  // carry-save steps of the lane 1 pool rooms, proven alone and assumed with their outputs cut
`ifdef ENQ_ROOMS
  localparam ROOMS_ASSUME = 0;
`else
  localparam ROOMS_ASSUME = 1;
`endif

  bv_adm_enq_rooms #(
      .ROOM_W(ROOM_W),
      .ASSUME(ROOMS_ASSUME)
  ) u_rooms (
      .len0                (enq_len_s2[0+:LEN_W]),
      .us_sum              (u_enq.us_sum),
      .us_carry            (u_enq.us_carry),
      .uh_sum              (u_enq.uh_sum),
      .uh_carry            (u_enq.uh_carry),
      .gr0_sum             (u_enq.gr0_sum),
      .gr0_carry           (u_enq.gr0_carry),
      .gs0_sum             (u_enq.gs0_sum),
      .gs0_carry           (u_enq.gs0_carry),
      .gr_rem_sum          (u_enq.gr_rem_sum),
      .gr_rem_carry        (u_enq.gr_rem_carry),
      .us_len_sum          (u_enq.us_len_sum),
      .us_len_carry        (u_enq.us_len_carry),
      .us_part_sum         (u_enq.us_part_sum),
      .us_part_carry       (u_enq.us_part_carry),
      .us_thresh_sum       (u_enq.us_thresh_sum),
      .us_thresh_carry     (u_enq.us_thresh_carry),
      .uh_len_sum          (u_enq.uh_len_sum),
      .uh_len_carry        (u_enq.uh_len_carry),
      .uh_part_sum         (u_enq.uh_part_sum),
      .uh_part_carry       (u_enq.uh_part_carry),
      .uh_thresh_len_sum   (u_enq.uh_thresh_len_sum),
      .uh_thresh_len_carry (u_enq.uh_thresh_len_carry),
      .uh_thresh_part_sum  (u_enq.uh_thresh_part_sum),
      .uh_thresh_part_carry(u_enq.uh_thresh_part_carry),
      .uh_pool_len_sum     (u_enq.uh_pool_len_sum),
      .uh_pool_len_carry   (u_enq.uh_pool_len_carry),
      .uh_pool_part_sum    (u_enq.uh_pool_part_sum),
      .uh_pool_part_carry  (u_enq.uh_pool_part_carry),
      .pools_none_sum      (u_enq.pools_none_sum),
      .pools_none_carry    (u_enq.pools_none_carry),
      .pools_len_sum       (u_enq.pools_len_sum),
      .pools_len_carry     (u_enq.pools_len_carry),
      .pools_part_sum      (u_enq.pools_part_sum),
      .pools_part_carry    (u_enq.pools_part_carry)
  );

`ifndef ENQ_ROOMS
  bv_adm_enq_contract #(
      .ROOM_W(ROOM_W),
      .PART_W(PART_W),
      .ASSUME(0),
      .TERM  (`ENQ_TERM)
  ) u_contract (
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
      .prev_enq_eff    (prev_enq_eff),
      .prev_enq_gr     (prev_enq_gr),
      .prev_enq_gs     (prev_enq_gs),
      .prev_enq_gh     (prev_enq_gh),
      .prev_enq_qr     (prev_enq_qr),
      .prev_enq_qs     (prev_enq_qs),
      .prev_rel_eff    (prev_rel_eff),
      .prev_rel_gr     (prev_rel_gr),
      .prev_rel_gs     (prev_rel_gs),
      .prev_rel_gh     (prev_rel_gh),
      .prev_rel_qr     (prev_rel_qr),
      .prev_rel_qs     (prev_rel_qs),
      .enq_admit_s2    (enq_admit_s2),
      .enq_reason_s2   (enq_reason_s2),
      .enq_gr_s2       (enq_gr_s2),
      .enq_gs_s2       (enq_gs_s2),
      .enq_gh_s2       (enq_gh_s2),
      .enq_qr_s2       (enq_qr_s2),
      .enq_qs_s2       (enq_qs_s2)
  );
`endif

  // leaf blocks are cut and replaced by their proven contracts, which the rooms need not
`ifndef ENQ_ROOMS
  genvar lane;
  genvar kase;

  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_fwd
      bv_adm_fwd_contract #(
          .ROOM_W(ROOM_W),
          .ASSUME(1)
      ) u_gr (
          .base (u_enq.g_room[lane].u_fwd_gr.base),
          .add0 (u_enq.g_room[lane].u_fwd_gr.add0),
          .add1 (u_enq.g_room[lane].u_fwd_gr.add1),
          .sub0 (u_enq.g_room[lane].u_fwd_gr.sub0),
          .sub1 (u_enq.g_room[lane].u_fwd_gr.sub1),
          .sum  (u_enq.g_room[lane].u_fwd_gr.sum),
          .carry(u_enq.g_room[lane].u_fwd_gr.carry)
      );

      bv_adm_fwd_contract #(
          .ROOM_W(ROOM_W),
          .ASSUME(1)
      ) u_gs (
          .base (u_enq.g_room[lane].u_fwd_gs.base),
          .add0 (u_enq.g_room[lane].u_fwd_gs.add0),
          .add1 (u_enq.g_room[lane].u_fwd_gs.add1),
          .sub0 (u_enq.g_room[lane].u_fwd_gs.sub0),
          .sub1 (u_enq.g_room[lane].u_fwd_gs.sub1),
          .sum  (u_enq.g_room[lane].u_fwd_gs.sum),
          .carry(u_enq.g_room[lane].u_fwd_gs.carry)
      );

      bv_adm_fwd_contract #(
          .ROOM_W(ROOM_W),
          .ASSUME(1)
      ) u_gh (
          .base (u_enq.g_room[lane].u_fwd_gh.base),
          .add0 (u_enq.g_room[lane].u_fwd_gh.add0),
          .add1 (u_enq.g_room[lane].u_fwd_gh.add1),
          .sub0 (u_enq.g_room[lane].u_fwd_gh.sub0),
          .sub1 (u_enq.g_room[lane].u_fwd_gh.sub1),
          .sum  (u_enq.g_room[lane].u_fwd_gh.sum),
          .carry(u_enq.g_room[lane].u_fwd_gh.carry)
      );

      bv_adm_fwd_contract #(
          .ROOM_W(ROOM_W),
          .ASSUME(1)
      ) u_qr (
          .base (u_enq.g_room[lane].u_fwd_qr.base),
          .add0 (u_enq.g_room[lane].u_fwd_qr.add0),
          .add1 (u_enq.g_room[lane].u_fwd_qr.add1),
          .sub0 (u_enq.g_room[lane].u_fwd_qr.sub0),
          .sub1 (u_enq.g_room[lane].u_fwd_qr.sub1),
          .sum  (u_enq.g_room[lane].u_fwd_qr.sum),
          .carry(u_enq.g_room[lane].u_fwd_qr.carry)
      );

      bv_adm_fwd_contract #(
          .ROOM_W(ROOM_W),
          .ASSUME(1)
      ) u_qs (
          .base (u_enq.g_room[lane].u_fwd_qs.base),
          .add0 (u_enq.g_room[lane].u_fwd_qs.add0),
          .add1 (u_enq.g_room[lane].u_fwd_qs.add1),
          .sub0 (u_enq.g_room[lane].u_fwd_qs.sub0),
          .sub1 (u_enq.g_room[lane].u_fwd_qs.sub1),
          .sum  (u_enq.g_room[lane].u_fwd_qs.sum),
          .carry(u_enq.g_room[lane].u_fwd_qs.carry)
      );

    end

    for (kase = 0; kase < 9; kase = kase + 1) begin : g_case
      bv_adm_grp_contract #(
          .ROOM_W(ROOM_W),
          .PART_W(PART_W),
          .ASSUME(1)
      ) u_grp1 (
          .len             (u_enq.g_case[kase].u_grp1.len),
          .lossless        (u_enq.g_case[kase].u_grp1.lossless),
          .room_gr_sum     (u_enq.g_case[kase].u_grp1.room_gr_sum),
          .room_gr_carry   (u_enq.g_case[kase].u_grp1.room_gr_carry),
          .room_gs_sum     (u_enq.g_case[kase].u_grp1.room_gs_sum),
          .room_gs_carry   (u_enq.g_case[kase].u_grp1.room_gs_carry),
          .room_gh_sum     (u_enq.g_case[kase].u_grp1.room_gh_sum),
          .room_gh_carry   (u_enq.g_case[kase].u_grp1.room_gh_carry),
          .room_us_sum     (u_enq.g_case[kase].u_grp1.room_us_sum),
          .room_us_carry   (u_enq.g_case[kase].u_grp1.room_us_carry),
          .room_uh_sum     (u_enq.g_case[kase].u_grp1.room_uh_sum),
          .room_uh_carry   (u_enq.g_case[kase].u_grp1.room_uh_carry),
          .room_pools_sum  (u_enq.g_case[kase].u_grp1.room_pools_sum),
          .room_pools_carry(u_enq.g_case[kase].u_grp1.room_pools_carry),
          .fit_res         (u_enq.g_case[kase].u_grp1.fit_res),
          .full_res        (u_enq.g_case[kase].u_grp1.full_res),
          .pool_ok         (u_enq.g_case[kase].u_grp1.pool_ok),
          .hdrm_ok         (u_enq.g_case[kase].u_grp1.hdrm_ok),
          .shared_all      (u_enq.g_case[kase].u_grp1.shared_all),
          .shared_none     (u_enq.g_case[kase].u_grp1.shared_none),
          .shared_thresh   (u_enq.g_case[kase].u_grp1.shared_thresh),
          .shared_pool     (u_enq.g_case[kase].u_grp1.shared_pool),
          .part_gr         (u_enq.g_case[kase].u_grp1.part_gr),
          .part_gs         (u_enq.g_case[kase].u_grp1.part_gs),
          .part_gh         (u_enq.g_case[kase].u_grp1.part_gh)
      );

    end
  endgenerate

  bv_adm_fwd_contract #(
      .ROOM_W(ROOM_W),
      .ASSUME(1)
  ) u_fwd_us (
      .base (u_enq.u_fwd_us.base),
      .add0 (u_enq.u_fwd_us.add0),
      .add1 (u_enq.u_fwd_us.add1),
      .sub0 (u_enq.u_fwd_us.sub0),
      .sub1 (u_enq.u_fwd_us.sub1),
      .sum  (u_enq.u_fwd_us.sum),
      .carry(u_enq.u_fwd_us.carry)
  );

  bv_adm_fwd_contract #(
      .ROOM_W(ROOM_W),
      .ASSUME(1)
  ) u_fwd_uh (
      .base (u_enq.u_fwd_uh.base),
      .add0 (u_enq.u_fwd_uh.add0),
      .add1 (u_enq.u_fwd_uh.add1),
      .sub0 (u_enq.u_fwd_uh.sub0),
      .sub1 (u_enq.u_fwd_uh.sub1),
      .sum  (u_enq.u_fwd_uh.sum),
      .carry(u_enq.u_fwd_uh.carry)
  );

  bv_adm_grp_contract #(
      .ROOM_W(ROOM_W),
      .PART_W(PART_W),
      .ASSUME(1)
  ) u_grp0 (
      .len             (u_enq.u_grp0.len),
      .lossless        (u_enq.u_grp0.lossless),
      .room_gr_sum     (u_enq.u_grp0.room_gr_sum),
      .room_gr_carry   (u_enq.u_grp0.room_gr_carry),
      .room_gs_sum     (u_enq.u_grp0.room_gs_sum),
      .room_gs_carry   (u_enq.u_grp0.room_gs_carry),
      .room_gh_sum     (u_enq.u_grp0.room_gh_sum),
      .room_gh_carry   (u_enq.u_grp0.room_gh_carry),
      .room_us_sum     (u_enq.u_grp0.room_us_sum),
      .room_us_carry   (u_enq.u_grp0.room_us_carry),
      .room_uh_sum     (u_enq.u_grp0.room_uh_sum),
      .room_uh_carry   (u_enq.u_grp0.room_uh_carry),
      .room_pools_sum  (u_enq.u_grp0.room_pools_sum),
      .room_pools_carry(u_enq.u_grp0.room_pools_carry),
      .fit_res         (u_enq.u_grp0.fit_res),
      .full_res        (u_enq.u_grp0.full_res),
      .pool_ok         (u_enq.u_grp0.pool_ok),
      .hdrm_ok         (u_enq.u_grp0.hdrm_ok),
      .shared_all      (u_enq.u_grp0.shared_all),
      .shared_none     (u_enq.u_grp0.shared_none),
      .shared_thresh   (u_enq.u_grp0.shared_thresh),
      .shared_pool     (u_enq.u_grp0.shared_pool),
      .part_gr         (u_enq.u_grp0.part_gr),
      .part_gs         (u_enq.u_grp0.part_gs),
      .part_gh         (u_enq.u_grp0.part_gh)
  );

  bv_adm_grp_contract #(
      .ROOM_W(ROOM_W),
      .PART_W(PART_W),
      .ASSUME(1)
  ) u_grp_pair (
      .len             (u_enq.u_grp_pair.len),
      .lossless        (u_enq.u_grp_pair.lossless),
      .room_gr_sum     (u_enq.u_grp_pair.room_gr_sum),
      .room_gr_carry   (u_enq.u_grp_pair.room_gr_carry),
      .room_gs_sum     (u_enq.u_grp_pair.room_gs_sum),
      .room_gs_carry   (u_enq.u_grp_pair.room_gs_carry),
      .room_gh_sum     (u_enq.u_grp_pair.room_gh_sum),
      .room_gh_carry   (u_enq.u_grp_pair.room_gh_carry),
      .room_us_sum     (u_enq.u_grp_pair.room_us_sum),
      .room_us_carry   (u_enq.u_grp_pair.room_us_carry),
      .room_uh_sum     (u_enq.u_grp_pair.room_uh_sum),
      .room_uh_carry   (u_enq.u_grp_pair.room_uh_carry),
      .room_pools_sum  (u_enq.u_grp_pair.room_pools_sum),
      .room_pools_carry(u_enq.u_grp_pair.room_pools_carry),
      .fit_res         (u_enq.u_grp_pair.fit_res),
      .full_res        (u_enq.u_grp_pair.full_res),
      .pool_ok         (u_enq.u_grp_pair.pool_ok),
      .hdrm_ok         (u_enq.u_grp_pair.hdrm_ok),
      .shared_all      (u_enq.u_grp_pair.shared_all),
      .shared_none     (u_enq.u_grp_pair.shared_none),
      .shared_thresh   (u_enq.u_grp_pair.shared_thresh),
      .shared_pool     (u_enq.u_grp_pair.shared_pool),
      .part_gr         (u_enq.u_grp_pair.part_gr),
      .part_gs         (u_enq.u_grp_pair.part_gs),
      .part_gh         (u_enq.u_grp_pair.part_gh)
  );

  bv_adm_que_contract #(
      .ROOM_W(ROOM_W),
      .PART_W(PART_W),
      .ASSUME(1)
  ) u_que0 (
      .len          (u_enq.u_que0.len),
      .room_qr_sum  (u_enq.u_que0.room_qr_sum),
      .room_qr_carry(u_enq.u_que0.room_qr_carry),
      .room_qs_sum  (u_enq.u_que0.room_qs_sum),
      .room_qs_carry(u_enq.u_que0.room_qs_carry),
      .thresh_ok    (u_enq.u_que0.thresh_ok),
      .part_qr      (u_enq.u_que0.part_qr),
      .part_qs      (u_enq.u_que0.part_qs)
  );

  bv_adm_que_contract #(
      .ROOM_W(ROOM_W),
      .PART_W(PART_W),
      .ASSUME(1)
  ) u_que_pair (
      .len          (u_enq.u_que_pair.len),
      .room_qr_sum  (u_enq.u_que_pair.room_qr_sum),
      .room_qr_carry(u_enq.u_que_pair.room_qr_carry),
      .room_qs_sum  (u_enq.u_que_pair.room_qs_sum),
      .room_qs_carry(u_enq.u_que_pair.room_qs_carry),
      .thresh_ok    (u_enq.u_que_pair.thresh_ok),
      .part_qr      (u_enq.u_que_pair.part_qr),
      .part_qs      (u_enq.u_que_pair.part_qs)
  );

  bv_adm_que_contract #(
      .ROOM_W(ROOM_W),
      .PART_W(PART_W),
      .ASSUME(1)
  ) u_que1 (
      .len          (u_enq.u_que1.len),
      .room_qr_sum  (u_enq.u_que1.room_qr_sum),
      .room_qr_carry(u_enq.u_que1.room_qr_carry),
      .room_qs_sum  (u_enq.u_que1.room_qs_sum),
      .room_qs_carry(u_enq.u_que1.room_qs_carry),
      .thresh_ok    (u_enq.u_que1.thresh_ok),
      .part_qr      (u_enq.u_que1.part_qr),
      .part_qs      (u_enq.u_que1.part_qs)
  );
`endif

endmodule
