module bv_adm_rls #(
    parameter NUM_PORTS = 4,
    parameter NUM_PRIOS = 8,
    parameter NUM_CELLS = 16384,
    parameter ROOM_W = 13,
    parameter PART_W = 7
) (
    rel_len_s2,
    rel_len_pair_s2,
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
    prev_rel_qs,
    rel_fine_s2,
    rel_count_err_s2,
    rel_gr_s2,
    rel_gs_s2,
    rel_gh_s2,
    rel_qr_s2,
    rel_qs_s2
);

  `include "bv_defs.vh"
  `include "bv_widths.vh"

  input wire [2*LEN_W-1:0] rel_len_s2;
  input wire [PART_W-1:0] rel_len_pair_s2;
  input wire [1:0] rel_live_s2;
  input wire [2*ROOM_W-1:0] rel_cnt_gt_s2;
  input wire [2*ROOM_W-1:0] rel_cnt_gh_s2;
  input wire [2*ROOM_W-1:0] rel_cnt_gs_s2;
  input wire [2*ROOM_W-1:0] rel_cnt_qt_s2;
  input wire [2*ROOM_W-1:0] rel_cnt_qs_s2;
  input wire [7:0] rel_grp_match_s2;
  input wire [7:0] rel_que_match_s2;
  input wire rel_same_grp_s2;
  input wire rel_same_que_s2;
  input wire [1:0] prev_enq_eff;
  input wire [2*LEN_W-1:0] prev_enq_len;
  input wire [2*LEN_W-1:0] prev_enq_gs;
  input wire [2*LEN_W-1:0] prev_enq_gh;
  input wire [2*LEN_W-1:0] prev_enq_qs;
  input wire [1:0] prev_rel_eff;
  input wire [2*LEN_W-1:0] prev_rel_len;
  input wire [2*LEN_W-1:0] prev_rel_gs;
  input wire [2*LEN_W-1:0] prev_rel_gh;
  input wire [2*LEN_W-1:0] prev_rel_qs;
  output wire [1:0] rel_fine_s2;
  output wire [1:0] rel_count_err_s2;
  output wire [2*LEN_W-1:0] rel_gr_s2;
  output wire [2*LEN_W-1:0] rel_gs_s2;
  output wire [2*LEN_W-1:0] rel_gh_s2;
  output wire [2*LEN_W-1:0] rel_qr_s2;
  output wire [2*LEN_W-1:0] rel_qs_s2;

  function [LEN_W-1:0] mask_len;
    input [LEN_W-1:0] value;
    input enable;
    begin
      mask_len = enable ? value : {LEN_W{1'b0}};
    end
  endfunction

  genvar lane;

  // forward the previous batch into carry-save counts
  wire [2*ROOM_W-1:0] gt_sum;
  wire [2*ROOM_W-1:0] gt_carry;
  wire [2*ROOM_W-1:0] gh_sum;
  wire [2*ROOM_W-1:0] gh_carry;
  wire [2*ROOM_W-1:0] gs_sum;
  wire [2*ROOM_W-1:0] gs_carry;
  wire [2*ROOM_W-1:0] qt_sum;
  wire [2*ROOM_W-1:0] qt_carry;
  wire [2*ROOM_W-1:0] qs_sum;
  wire [2*ROOM_W-1:0] qs_carry;

  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_count
      wire [3:0] grp_hit = rel_grp_match_s2[4*lane+:4] & {prev_rel_eff, prev_enq_eff};
      wire [3:0] que_hit = rel_que_match_s2[4*lane+:4] & {prev_rel_eff, prev_enq_eff};

      bv_adm_fwd #(
          .NUM_PORTS(NUM_PORTS),
          .NUM_PRIOS(NUM_PRIOS),
          .NUM_CELLS(NUM_CELLS),
          .ROOM_W   (ROOM_W)
      ) u_fwd_gt (
          .base (rel_cnt_gt_s2[ROOM_W*lane+:ROOM_W]),
          .add0 (mask_len(prev_enq_len[0+:LEN_W], grp_hit[0])),
          .add1 (mask_len(prev_enq_len[LEN_W+:LEN_W], grp_hit[1])),
          .sub0 (mask_len(prev_rel_len[0+:LEN_W], grp_hit[2])),
          .sub1 (mask_len(prev_rel_len[LEN_W+:LEN_W], grp_hit[3])),
          .sum  (gt_sum[ROOM_W*lane+:ROOM_W]),
          .carry(gt_carry[ROOM_W*lane+:ROOM_W])
      );

      bv_adm_fwd #(
          .NUM_PORTS(NUM_PORTS),
          .NUM_PRIOS(NUM_PRIOS),
          .NUM_CELLS(NUM_CELLS),
          .ROOM_W   (ROOM_W)
      ) u_fwd_gh (
          .base (rel_cnt_gh_s2[ROOM_W*lane+:ROOM_W]),
          .add0 (mask_len(prev_enq_gh[0+:LEN_W], grp_hit[0])),
          .add1 (mask_len(prev_enq_gh[LEN_W+:LEN_W], grp_hit[1])),
          .sub0 (mask_len(prev_rel_gh[0+:LEN_W], grp_hit[2])),
          .sub1 (mask_len(prev_rel_gh[LEN_W+:LEN_W], grp_hit[3])),
          .sum  (gh_sum[ROOM_W*lane+:ROOM_W]),
          .carry(gh_carry[ROOM_W*lane+:ROOM_W])
      );

      bv_adm_fwd #(
          .NUM_PORTS(NUM_PORTS),
          .NUM_PRIOS(NUM_PRIOS),
          .NUM_CELLS(NUM_CELLS),
          .ROOM_W   (ROOM_W)
      ) u_fwd_gs (
          .base (rel_cnt_gs_s2[ROOM_W*lane+:ROOM_W]),
          .add0 (mask_len(prev_enq_gs[0+:LEN_W], grp_hit[0])),
          .add1 (mask_len(prev_enq_gs[LEN_W+:LEN_W], grp_hit[1])),
          .sub0 (mask_len(prev_rel_gs[0+:LEN_W], grp_hit[2])),
          .sub1 (mask_len(prev_rel_gs[LEN_W+:LEN_W], grp_hit[3])),
          .sum  (gs_sum[ROOM_W*lane+:ROOM_W]),
          .carry(gs_carry[ROOM_W*lane+:ROOM_W])
      );

      bv_adm_fwd #(
          .NUM_PORTS(NUM_PORTS),
          .NUM_PRIOS(NUM_PRIOS),
          .NUM_CELLS(NUM_CELLS),
          .ROOM_W   (ROOM_W)
      ) u_fwd_qt (
          .base (rel_cnt_qt_s2[ROOM_W*lane+:ROOM_W]),
          .add0 (mask_len(prev_enq_len[0+:LEN_W], que_hit[0])),
          .add1 (mask_len(prev_enq_len[LEN_W+:LEN_W], que_hit[1])),
          .sub0 (mask_len(prev_rel_len[0+:LEN_W], que_hit[2])),
          .sub1 (mask_len(prev_rel_len[LEN_W+:LEN_W], que_hit[3])),
          .sum  (qt_sum[ROOM_W*lane+:ROOM_W]),
          .carry(qt_carry[ROOM_W*lane+:ROOM_W])
      );

      bv_adm_fwd #(
          .NUM_PORTS(NUM_PORTS),
          .NUM_PRIOS(NUM_PRIOS),
          .NUM_CELLS(NUM_CELLS),
          .ROOM_W   (ROOM_W)
      ) u_fwd_qs (
          .base (rel_cnt_qs_s2[ROOM_W*lane+:ROOM_W]),
          .add0 (mask_len(prev_enq_qs[0+:LEN_W], que_hit[0])),
          .add1 (mask_len(prev_enq_qs[LEN_W+:LEN_W], que_hit[1])),
          .sub0 (mask_len(prev_rel_qs[0+:LEN_W], que_hit[2])),
          .sub1 (mask_len(prev_rel_qs[LEN_W+:LEN_W], que_hit[3])),
          .sum  (qs_sum[ROOM_W*lane+:ROOM_W]),
          .carry(qs_carry[ROOM_W*lane+:ROOM_W])
      );
    end
  endgenerate

  // lane 0, the pair n0 + n1 on lane 0's counts, and lane 1 alone
  wire [  PART_W-1:0] len0 = {1'b0, rel_len_s2[0+:LEN_W]};
  wire [  PART_W-1:0] len1 = {1'b0, rel_len_s2[LEN_W+:LEN_W]};

  wire [         2:0] grp_ok;
  wire [         2:0] que_ok;
  wire [3*PART_W-1:0] part_gr;
  wire [3*PART_W-1:0] part_gs;
  wire [3*PART_W-1:0] part_gh;
  wire [3*PART_W-1:0] part_qr;
  wire [3*PART_W-1:0] part_qs;

  bv_adm_ret #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PRIOS(NUM_PRIOS),
      .NUM_CELLS(NUM_CELLS),
      .ROOM_W   (ROOM_W),
      .PART_W   (PART_W)
  ) u_ret0 (
      .len         (len0),
      .cnt_gt_sum  (gt_sum[0+:ROOM_W]),
      .cnt_gt_carry(gt_carry[0+:ROOM_W]),
      .cnt_gh_sum  (gh_sum[0+:ROOM_W]),
      .cnt_gh_carry(gh_carry[0+:ROOM_W]),
      .cnt_gs_sum  (gs_sum[0+:ROOM_W]),
      .cnt_gs_carry(gs_carry[0+:ROOM_W]),
      .cnt_qt_sum  (qt_sum[0+:ROOM_W]),
      .cnt_qt_carry(qt_carry[0+:ROOM_W]),
      .cnt_qs_sum  (qs_sum[0+:ROOM_W]),
      .cnt_qs_carry(qs_carry[0+:ROOM_W]),
      .grp_ok      (grp_ok[0]),
      .que_ok      (que_ok[0]),
      .part_gr     (part_gr[0+:PART_W]),
      .part_gs     (part_gs[0+:PART_W]),
      .part_gh     (part_gh[0+:PART_W]),
      .part_qr     (part_qr[0+:PART_W]),
      .part_qs     (part_qs[0+:PART_W])
  );

  bv_adm_ret #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PRIOS(NUM_PRIOS),
      .NUM_CELLS(NUM_CELLS),
      .ROOM_W   (ROOM_W),
      .PART_W   (PART_W)
  ) u_ret_pair (
      .len         (rel_len_pair_s2),
      .cnt_gt_sum  (gt_sum[0+:ROOM_W]),
      .cnt_gt_carry(gt_carry[0+:ROOM_W]),
      .cnt_gh_sum  (gh_sum[0+:ROOM_W]),
      .cnt_gh_carry(gh_carry[0+:ROOM_W]),
      .cnt_gs_sum  (gs_sum[0+:ROOM_W]),
      .cnt_gs_carry(gs_carry[0+:ROOM_W]),
      .cnt_qt_sum  (qt_sum[0+:ROOM_W]),
      .cnt_qt_carry(qt_carry[0+:ROOM_W]),
      .cnt_qs_sum  (qs_sum[0+:ROOM_W]),
      .cnt_qs_carry(qs_carry[0+:ROOM_W]),
      .grp_ok      (grp_ok[2]),
      .que_ok      (que_ok[2]),
      .part_gr     (part_gr[2*PART_W+:PART_W]),
      .part_gs     (part_gs[2*PART_W+:PART_W]),
      .part_gh     (part_gh[2*PART_W+:PART_W]),
      .part_qr     (part_qr[2*PART_W+:PART_W]),
      .part_qs     (part_qs[2*PART_W+:PART_W])
  );

  bv_adm_ret #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PRIOS(NUM_PRIOS),
      .NUM_CELLS(NUM_CELLS),
      .ROOM_W   (ROOM_W),
      .PART_W   (PART_W)
  ) u_ret1 (
      .len         (len1),
      .cnt_gt_sum  (gt_sum[ROOM_W+:ROOM_W]),
      .cnt_gt_carry(gt_carry[ROOM_W+:ROOM_W]),
      .cnt_gh_sum  (gh_sum[ROOM_W+:ROOM_W]),
      .cnt_gh_carry(gh_carry[ROOM_W+:ROOM_W]),
      .cnt_gs_sum  (gs_sum[ROOM_W+:ROOM_W]),
      .cnt_gs_carry(gs_carry[ROOM_W+:ROOM_W]),
      .cnt_qt_sum  (qt_sum[ROOM_W+:ROOM_W]),
      .cnt_qt_carry(qt_carry[ROOM_W+:ROOM_W]),
      .cnt_qs_sum  (qs_sum[ROOM_W+:ROOM_W]),
      .cnt_qs_carry(qs_carry[ROOM_W+:ROOM_W]),
      .grp_ok      (grp_ok[1]),
      .que_ok      (que_ok[1]),
      .part_gr     (part_gr[PART_W+:PART_W]),
      .part_gs     (part_gs[PART_W+:PART_W]),
      .part_gh     (part_gh[PART_W+:PART_W]),
      .part_qr     (part_qr[PART_W+:PART_W]),
      .part_qs     (part_qs[PART_W+:PART_W])
  );

  wire              fine0 = rel_live_s2[0] && grp_ok[0] && que_ok[0];

  // lane 1 sees lane 0's return only where they share a group or queue
  wire              join_grp = fine0 && rel_same_grp_s2;
  wire              join_que = fine0 && rel_same_que_s2;

  wire              grp_ok1 = join_grp ? grp_ok[2] : grp_ok[1];
  wire              que_ok1 = join_que ? que_ok[2] : que_ok[1];
  wire              fine1 = rel_live_s2[1] && grp_ok1 && que_ok1;

  wire [PART_W-1:0] gr0 = part_gr[0+:PART_W];
  wire [PART_W-1:0] gs0 = part_gs[0+:PART_W];
  wire [PART_W-1:0] gh0 = part_gh[0+:PART_W];
  wire [PART_W-1:0] qr0 = part_qr[0+:PART_W];
  wire [PART_W-1:0] qs0 = part_qs[0+:PART_W];
  wire [PART_W-1:0] gr1 = join_grp ? part_gr[2*PART_W+:PART_W] - gr0 : part_gr[PART_W+:PART_W];
  wire [PART_W-1:0] gs1 = join_grp ? part_gs[2*PART_W+:PART_W] - gs0 : part_gs[PART_W+:PART_W];
  wire [PART_W-1:0] gh1 = join_grp ? part_gh[2*PART_W+:PART_W] - gh0 : part_gh[PART_W+:PART_W];
  wire [PART_W-1:0] qr1 = join_que ? part_qr[2*PART_W+:PART_W] - qr0 : part_qr[PART_W+:PART_W];
  wire [PART_W-1:0] qs1 = join_que ? part_qs[2*PART_W+:PART_W] - qs0 : part_qs[PART_W+:PART_W];

  assign rel_fine_s2 = {fine1, fine0};
  assign rel_count_err_s2 = rel_live_s2 & ~{fine1, fine0};
  assign rel_gr_s2 = {gr1[LEN_W-1:0], gr0[LEN_W-1:0]};
  assign rel_gs_s2 = {gs1[LEN_W-1:0], gs0[LEN_W-1:0]};
  assign rel_gh_s2 = {gh1[LEN_W-1:0], gh0[LEN_W-1:0]};
  assign rel_qr_s2 = {qr1[LEN_W-1:0], qr0[LEN_W-1:0]};
  assign rel_qs_s2 = {qs1[LEN_W-1:0], qs0[LEN_W-1:0]};

  // the top bit of a single lane's part is always zero
  wire unused_parts = &{
    1'b0,
    gr1[PART_W-1],
    gr0[PART_W-1],
    gs1[PART_W-1],
    gs0[PART_W-1],
    gh1[PART_W-1],
    gh0[PART_W-1],
    qr1[PART_W-1],
    qr0[PART_W-1],
    qs1[PART_W-1],
    qs0[PART_W-1]
  };

endmodule
