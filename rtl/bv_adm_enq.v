module bv_adm_enq #(
    parameter NUM_PORTS = 4,
    parameter NUM_PRIOS = 8,
    parameter NUM_CELLS = 16384,
    parameter ROOM_W = 13,
    parameter PART_W = 7
) (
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
    prev_rel_qs,
    enq_admit_s2,
    enq_reason_s2,
    enq_gr_s2,
    enq_gs_s2,
    enq_gh_s2,
    enq_qr_s2,
    enq_qs_s2
);

  `include "bv_defs.vh"
  `include "bv_widths.vh"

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
  output wire [1:0] enq_admit_s2;
  output wire [2*REASON_W-1:0] enq_reason_s2;
  output wire [2*LEN_W-1:0] enq_gr_s2;
  output wire [2*LEN_W-1:0] enq_gs_s2;
  output wire [2*LEN_W-1:0] enq_gh_s2;
  output wire [2*LEN_W-1:0] enq_qr_s2;
  output wire [2*LEN_W-1:0] enq_qs_s2;

  // ways lane 0 can take from the two pools, r0 = n0 (len) or n0 - room_gr (part)
  localparam NUM_CASES = 9;
  localparam CASE_NONE = 0;
  localparam CASE_SHARED_LEN = 1;
  localparam CASE_SHARED_PART = 2;
  localparam CASE_THRESH_LEN = 3;
  localparam CASE_THRESH_PART = 4;
  localparam CASE_POOL_LEN = 5;
  localparam CASE_POOL_PART = 6;
  localparam CASE_HDRM_LEN = 7;
  localparam CASE_HDRM_PART = 8;

  localparam [ROOM_W-1:0] ZERO_ROOM = {ROOM_W{1'b0}};

  function [2*ROOM_W-1:0] csa;
    input [ROOM_W-1:0] x;
    input [ROOM_W-1:0] y;
    input [ROOM_W-1:0] z;
    input cin;
    reg [ROOM_W-2:0] maj;
    begin
      maj = (x[ROOM_W-2:0] & y[ROOM_W-2:0]) | (x[ROOM_W-2:0] & z[ROOM_W-2:0]) |
          (y[ROOM_W-2:0] & z[ROOM_W-2:0]);
      csa = {maj, cin, x ^ y ^ z};
    end
  endfunction

  function [2*ROOM_W-1:0] add_pairs;
    input [ROOM_W-1:0] a_sum;
    input [ROOM_W-1:0] a_carry;
    input [ROOM_W-1:0] b_sum;
    input [ROOM_W-1:0] b_carry;
    reg [ROOM_W-1:0] mid_sum;
    reg [ROOM_W-1:0] mid_carry;
    begin
      {mid_carry, mid_sum} = csa(a_sum, a_carry, b_sum, 1'b0);
      add_pairs = csa(mid_sum, mid_carry, b_carry, 1'b0);
    end
  endfunction

  function [2*ROOM_W-1:0] sub_pairs;
    input [ROOM_W-1:0] a_sum;
    input [ROOM_W-1:0] a_carry;
    input [ROOM_W-1:0] b_sum;
    input [ROOM_W-1:0] b_carry;
    reg [ROOM_W-1:0] mid_sum;
    reg [ROOM_W-1:0] mid_carry;
    begin
      {mid_carry, mid_sum} = csa(a_sum, a_carry, ~b_sum, 1'b1);
      sub_pairs = csa(mid_sum, mid_carry, ~b_carry, 1'b1);
    end
  endfunction

  function [LEN_W-1:0] mask_len;
    input [LEN_W-1:0] value;
    input enable;
    begin
      mask_len = enable ? value : {LEN_W{1'b0}};
    end
  endfunction

  genvar lane;
  genvar kase;

  // forward the previous batch into carry-save rooms
  wire [2*ROOM_W-1:0] room_gr_sum;
  wire [2*ROOM_W-1:0] room_gr_carry;
  wire [2*ROOM_W-1:0] room_gs_sum;
  wire [2*ROOM_W-1:0] room_gs_carry;
  wire [2*ROOM_W-1:0] room_gh_sum;
  wire [2*ROOM_W-1:0] room_gh_carry;
  wire [2*ROOM_W-1:0] room_qr_sum;
  wire [2*ROOM_W-1:0] room_qr_carry;
  wire [2*ROOM_W-1:0] room_qs_sum;
  wire [2*ROOM_W-1:0] room_qs_carry;

  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_room
      wire [3:0] grp_hit = enq_grp_match_s2[4*lane+:4] & {prev_rel_eff, prev_enq_eff};
      wire [3:0] que_hit = enq_que_match_s2[4*lane+:4] & {prev_rel_eff, prev_enq_eff};

      bv_adm_fwd #(
          .NUM_PORTS(NUM_PORTS),
          .NUM_PRIOS(NUM_PRIOS),
          .NUM_CELLS(NUM_CELLS),
          .ROOM_W   (ROOM_W)
      ) u_fwd_gr (
          .base (enq_room_gr_s2[ROOM_W*lane+:ROOM_W]),
          .add0 (mask_len(prev_rel_gr[0+:LEN_W], grp_hit[2])),
          .add1 (mask_len(prev_rel_gr[LEN_W+:LEN_W], grp_hit[3])),
          .sub0 (mask_len(prev_enq_gr[0+:LEN_W], grp_hit[0])),
          .sub1 (mask_len(prev_enq_gr[LEN_W+:LEN_W], grp_hit[1])),
          .sum  (room_gr_sum[ROOM_W*lane+:ROOM_W]),
          .carry(room_gr_carry[ROOM_W*lane+:ROOM_W])
      );

      bv_adm_fwd #(
          .NUM_PORTS(NUM_PORTS),
          .NUM_PRIOS(NUM_PRIOS),
          .NUM_CELLS(NUM_CELLS),
          .ROOM_W   (ROOM_W)
      ) u_fwd_gs (
          .base (enq_room_gs_s2[ROOM_W*lane+:ROOM_W]),
          .add0 (mask_len(prev_rel_gs[0+:LEN_W], grp_hit[2])),
          .add1 (mask_len(prev_rel_gs[LEN_W+:LEN_W], grp_hit[3])),
          .sub0 (mask_len(prev_enq_gs[0+:LEN_W], grp_hit[0])),
          .sub1 (mask_len(prev_enq_gs[LEN_W+:LEN_W], grp_hit[1])),
          .sum  (room_gs_sum[ROOM_W*lane+:ROOM_W]),
          .carry(room_gs_carry[ROOM_W*lane+:ROOM_W])
      );

      bv_adm_fwd #(
          .NUM_PORTS(NUM_PORTS),
          .NUM_PRIOS(NUM_PRIOS),
          .NUM_CELLS(NUM_CELLS),
          .ROOM_W   (ROOM_W)
      ) u_fwd_gh (
          .base (enq_room_gh_s2[ROOM_W*lane+:ROOM_W]),
          .add0 (mask_len(prev_rel_gh[0+:LEN_W], grp_hit[2])),
          .add1 (mask_len(prev_rel_gh[LEN_W+:LEN_W], grp_hit[3])),
          .sub0 (mask_len(prev_enq_gh[0+:LEN_W], grp_hit[0])),
          .sub1 (mask_len(prev_enq_gh[LEN_W+:LEN_W], grp_hit[1])),
          .sum  (room_gh_sum[ROOM_W*lane+:ROOM_W]),
          .carry(room_gh_carry[ROOM_W*lane+:ROOM_W])
      );

      bv_adm_fwd #(
          .NUM_PORTS(NUM_PORTS),
          .NUM_PRIOS(NUM_PRIOS),
          .NUM_CELLS(NUM_CELLS),
          .ROOM_W   (ROOM_W)
      ) u_fwd_qr (
          .base (enq_room_qr_s2[ROOM_W*lane+:ROOM_W]),
          .add0 (mask_len(prev_rel_qr[0+:LEN_W], que_hit[2])),
          .add1 (mask_len(prev_rel_qr[LEN_W+:LEN_W], que_hit[3])),
          .sub0 (mask_len(prev_enq_qr[0+:LEN_W], que_hit[0])),
          .sub1 (mask_len(prev_enq_qr[LEN_W+:LEN_W], que_hit[1])),
          .sum  (room_qr_sum[ROOM_W*lane+:ROOM_W]),
          .carry(room_qr_carry[ROOM_W*lane+:ROOM_W])
      );

      bv_adm_fwd #(
          .NUM_PORTS(NUM_PORTS),
          .NUM_PRIOS(NUM_PRIOS),
          .NUM_CELLS(NUM_CELLS),
          .ROOM_W   (ROOM_W)
      ) u_fwd_qs (
          .base (enq_room_qs_s2[ROOM_W*lane+:ROOM_W]),
          .add0 (mask_len(prev_rel_qs[0+:LEN_W], que_hit[2])),
          .add1 (mask_len(prev_rel_qs[LEN_W+:LEN_W], que_hit[3])),
          .sub0 (mask_len(prev_enq_qs[0+:LEN_W], que_hit[0])),
          .sub1 (mask_len(prev_enq_qs[LEN_W+:LEN_W], que_hit[1])),
          .sum  (room_qs_sum[ROOM_W*lane+:ROOM_W]),
          .carry(room_qs_carry[ROOM_W*lane+:ROOM_W])
      );
    end
  endgenerate

  wire [ROOM_W-1:0] us_sum;
  wire [ROOM_W-1:0] us_carry;
  wire [ROOM_W-1:0] uh_sum;
  wire [ROOM_W-1:0] uh_carry;

  bv_adm_fwd #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PRIOS(NUM_PRIOS),
      .NUM_CELLS(NUM_CELLS),
      .ROOM_W   (ROOM_W)
  ) u_fwd_us (
      .base (pool_room_us_s2),
      .add0 (mask_len(prev_rel_gs[0+:LEN_W], prev_rel_eff[0])),
      .add1 (mask_len(prev_rel_gs[LEN_W+:LEN_W], prev_rel_eff[1])),
      .sub0 (mask_len(prev_enq_gs[0+:LEN_W], prev_enq_eff[0])),
      .sub1 (mask_len(prev_enq_gs[LEN_W+:LEN_W], prev_enq_eff[1])),
      .sum  (us_sum),
      .carry(us_carry)
  );

  bv_adm_fwd #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PRIOS(NUM_PRIOS),
      .NUM_CELLS(NUM_CELLS),
      .ROOM_W   (ROOM_W)
  ) u_fwd_uh (
      .base (pool_room_uh_s2),
      .add0 (mask_len(prev_rel_gh[0+:LEN_W], prev_rel_eff[0])),
      .add1 (mask_len(prev_rel_gh[LEN_W+:LEN_W], prev_rel_eff[1])),
      .sub0 (mask_len(prev_enq_gh[0+:LEN_W], prev_enq_eff[0])),
      .sub1 (mask_len(prev_enq_gh[LEN_W+:LEN_W], prev_enq_eff[1])),
      .sum  (uh_sum),
      .carry(uh_carry)
  );

  // pool rooms left to lane 1 in each case of lane 0
  wire [ROOM_W-1:0] gr0_sum = room_gr_sum[0+:ROOM_W];
  wire [ROOM_W-1:0] gr0_carry = room_gr_carry[0+:ROOM_W];
  wire [ROOM_W-1:0] gs0_sum = room_gs_sum[0+:ROOM_W];
  wire [ROOM_W-1:0] gs0_carry = room_gs_carry[0+:ROOM_W];
  wire [ROOM_W-1:0] len0_inv = ~{{(ROOM_W - LEN_W) {1'b0}}, enq_len_s2[0+:LEN_W]};

  wire [ROOM_W-1:0] gr_rem_sum;
  wire [ROOM_W-1:0] gr_rem_carry;
  wire [ROOM_W-1:0] us_len_sum;
  wire [ROOM_W-1:0] us_len_carry;
  wire [ROOM_W-1:0] us_part_sum;
  wire [ROOM_W-1:0] us_part_carry;
  wire [ROOM_W-1:0] us_thresh_sum;
  wire [ROOM_W-1:0] us_thresh_carry;
  wire [ROOM_W-1:0] uh_len_sum;
  wire [ROOM_W-1:0] uh_len_carry;
  wire [ROOM_W-1:0] uh_part_sum;
  wire [ROOM_W-1:0] uh_part_carry;
  wire [ROOM_W-1:0] uh_thresh_len_sum;
  wire [ROOM_W-1:0] uh_thresh_len_carry;
  wire [ROOM_W-1:0] uh_thresh_part_sum;
  wire [ROOM_W-1:0] uh_thresh_part_carry;
  wire [ROOM_W-1:0] uh_pool_len_sum;
  wire [ROOM_W-1:0] uh_pool_len_carry;
  wire [ROOM_W-1:0] uh_pool_part_sum;
  wire [ROOM_W-1:0] uh_pool_part_carry;
  wire [ROOM_W-1:0] pools_none_sum;
  wire [ROOM_W-1:0] pools_none_carry;
  wire [ROOM_W-1:0] pools_len_sum;
  wire [ROOM_W-1:0] pools_len_carry;
  wire [ROOM_W-1:0] pools_part_sum;
  wire [ROOM_W-1:0] pools_part_carry;

  assign {gr_rem_carry, gr_rem_sum} = csa(gr0_sum, gr0_carry, len0_inv, 1'b1);
  assign {us_len_carry, us_len_sum} = csa(us_sum, us_carry, len0_inv, 1'b1);
  assign {us_part_carry, us_part_sum} = add_pairs(us_sum, us_carry, gr_rem_sum, gr_rem_carry);
  assign {us_thresh_carry, us_thresh_sum} = sub_pairs(us_sum, us_carry, gs0_sum, gs0_carry);
  assign {uh_len_carry, uh_len_sum} = csa(uh_sum, uh_carry, len0_inv, 1'b1);
  assign {uh_part_carry, uh_part_sum} = add_pairs(uh_sum, uh_carry, gr_rem_sum, gr_rem_carry);
  assign {uh_thresh_len_carry, uh_thresh_len_sum} = add_pairs(
      uh_len_sum, uh_len_carry, gs0_sum, gs0_carry
  );
  assign {uh_thresh_part_carry, uh_thresh_part_sum} = add_pairs(
      uh_part_sum, uh_part_carry, gs0_sum, gs0_carry
  );
  assign {uh_pool_len_carry, uh_pool_len_sum} = add_pairs(
      uh_len_sum, uh_len_carry, us_sum, us_carry
  );
  assign {uh_pool_part_carry, uh_pool_part_sum} = add_pairs(
      uh_part_sum, uh_part_carry, us_sum, us_carry
  );
  assign {pools_none_carry, pools_none_sum} = add_pairs(us_sum, us_carry, uh_sum, uh_carry);
  assign {pools_len_carry, pools_len_sum} = add_pairs(us_len_sum, us_len_carry, uh_sum, uh_carry);
  assign {pools_part_carry, pools_part_sum} = add_pairs(
      us_part_sum, us_part_carry, uh_sum, uh_carry
  );

  wire [NUM_CASES*ROOM_W-1:0] case_us_sum = {
    us_sum,
    us_sum,
    ZERO_ROOM,
    ZERO_ROOM,
    us_thresh_sum,
    us_thresh_sum,
    us_part_sum,
    us_len_sum,
    us_sum
  };
  wire [NUM_CASES*ROOM_W-1:0] case_us_carry = {
    us_carry,
    us_carry,
    ZERO_ROOM,
    ZERO_ROOM,
    us_thresh_carry,
    us_thresh_carry,
    us_part_carry,
    us_len_carry,
    us_carry
  };
  wire [NUM_CASES*ROOM_W-1:0] case_uh_sum = {
    uh_part_sum,
    uh_len_sum,
    uh_pool_part_sum,
    uh_pool_len_sum,
    uh_thresh_part_sum,
    uh_thresh_len_sum,
    uh_sum,
    uh_sum,
    uh_sum
  };
  wire [NUM_CASES*ROOM_W-1:0] case_uh_carry = {
    uh_part_carry,
    uh_len_carry,
    uh_pool_part_carry,
    uh_pool_len_carry,
    uh_thresh_part_carry,
    uh_thresh_len_carry,
    uh_carry,
    uh_carry,
    uh_carry
  };
  wire [NUM_CASES*ROOM_W-1:0] case_pools_sum = {
    pools_part_sum,
    pools_len_sum,
    pools_part_sum,
    pools_len_sum,
    pools_part_sum,
    pools_len_sum,
    pools_part_sum,
    pools_len_sum,
    pools_none_sum
  };
  wire [NUM_CASES*ROOM_W-1:0] case_pools_carry = {
    pools_part_carry,
    pools_len_carry,
    pools_part_carry,
    pools_len_carry,
    pools_part_carry,
    pools_len_carry,
    pools_part_carry,
    pools_len_carry,
    pools_none_carry
  };

  // lane 0
  wire [PART_W-1:0] len0 = {1'b0, enq_len_s2[0+:LEN_W]};
  wire [PART_W-1:0] len1 = {1'b0, enq_len_s2[LEN_W+:LEN_W]};

  wire fit0;
  wire full0;
  wire pool_ok0;
  wire hdrm_ok0;
  wire shared_all0;
  wire shared_none0;
  wire shared_thresh0;
  wire shared_pool0;
  wire [PART_W-1:0] gr0;
  wire [PART_W-1:0] gs0;
  wire [PART_W-1:0] gh0;
  wire thresh_ok0;
  wire [PART_W-1:0] qr0;
  wire [PART_W-1:0] qs0;

  bv_adm_grp #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PRIOS(NUM_PRIOS),
      .NUM_CELLS(NUM_CELLS),
      .ROOM_W   (ROOM_W),
      .PART_W   (PART_W)
  ) u_grp0 (
      .len             (len0),
      .lossless        (enq_lossless_s2[0]),
      .room_gr_sum     (gr0_sum),
      .room_gr_carry   (gr0_carry),
      .room_gs_sum     (gs0_sum),
      .room_gs_carry   (gs0_carry),
      .room_gh_sum     (room_gh_sum[0+:ROOM_W]),
      .room_gh_carry   (room_gh_carry[0+:ROOM_W]),
      .room_us_sum     (us_sum),
      .room_us_carry   (us_carry),
      .room_uh_sum     (uh_sum),
      .room_uh_carry   (uh_carry),
      .room_pools_sum  (pools_none_sum),
      .room_pools_carry(pools_none_carry),
      .fit_res         (fit0),
      .full_res        (full0),
      .pool_ok         (pool_ok0),
      .hdrm_ok         (hdrm_ok0),
      .shared_all      (shared_all0),
      .shared_none     (shared_none0),
      .shared_thresh   (shared_thresh0),
      .shared_pool     (shared_pool0),
      .part_gr         (gr0),
      .part_gs         (gs0),
      .part_gh         (gh0)
  );

  bv_adm_que #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PRIOS(NUM_PRIOS),
      .NUM_CELLS(NUM_CELLS),
      .ROOM_W   (ROOM_W),
      .PART_W   (PART_W)
  ) u_que0 (
      .len          (len0),
      .room_qr_sum  (room_qr_sum[0+:ROOM_W]),
      .room_qr_carry(room_qr_carry[0+:ROOM_W]),
      .room_qs_sum  (room_qs_sum[0+:ROOM_W]),
      .room_qs_carry(room_qs_carry[0+:ROOM_W]),
      .thresh_ok    (thresh_ok0),
      .part_qr      (qr0),
      .part_qs      (qs0)
  );

  wire lossless0 = enq_lossless_s2[0];
  wire lossless1 = enq_lossless_s2[1];

  wire [REASON_W-1:0] reason0 = lossless0 ? (hdrm_ok0 ? RSN_ADMIT : RSN_DROP_HDRM) :
      !thresh_ok0 ? RSN_DROP_THRESH : !pool_ok0 ? RSN_DROP_POOL : RSN_ADMIT;
  wire admit0 = enq_live_s2[0] && (reason0 == RSN_ADMIT);

  // lane 1 on lane 0's group or queue, from the split of n0 + n1
  wire pair_pool_ok;
  wire pair_hdrm_ok;
  wire [PART_W-1:0] pair_gr;
  wire [PART_W-1:0] pair_gs;
  wire [PART_W-1:0] pair_gh;
  wire pair_thresh_ok;
  wire [PART_W-1:0] pair_qr;
  wire [PART_W-1:0] pair_qs;
  wire pair_fit;
  wire pair_full;
  wire pair_shared_all;
  wire pair_shared_none;
  wire pair_shared_thresh;
  wire pair_shared_pool;

  bv_adm_grp #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PRIOS(NUM_PRIOS),
      .NUM_CELLS(NUM_CELLS),
      .ROOM_W   (ROOM_W),
      .PART_W   (PART_W)
  ) u_grp_pair (
      .len             (enq_len_pair_s2),
      .lossless        (lossless0),
      .room_gr_sum     (gr0_sum),
      .room_gr_carry   (gr0_carry),
      .room_gs_sum     (gs0_sum),
      .room_gs_carry   (gs0_carry),
      .room_gh_sum     (room_gh_sum[0+:ROOM_W]),
      .room_gh_carry   (room_gh_carry[0+:ROOM_W]),
      .room_us_sum     (us_sum),
      .room_us_carry   (us_carry),
      .room_uh_sum     (uh_sum),
      .room_uh_carry   (uh_carry),
      .room_pools_sum  (pools_none_sum),
      .room_pools_carry(pools_none_carry),
      .fit_res         (pair_fit),
      .full_res        (pair_full),
      .pool_ok         (pair_pool_ok),
      .hdrm_ok         (pair_hdrm_ok),
      .shared_all      (pair_shared_all),
      .shared_none     (pair_shared_none),
      .shared_thresh   (pair_shared_thresh),
      .shared_pool     (pair_shared_pool),
      .part_gr         (pair_gr),
      .part_gs         (pair_gs),
      .part_gh         (pair_gh)
  );

  bv_adm_que #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PRIOS(NUM_PRIOS),
      .NUM_CELLS(NUM_CELLS),
      .ROOM_W   (ROOM_W),
      .PART_W   (PART_W)
  ) u_que_pair (
      .len          (enq_len_pair_s2),
      .room_qr_sum  (room_qr_sum[0+:ROOM_W]),
      .room_qr_carry(room_qr_carry[0+:ROOM_W]),
      .room_qs_sum  (room_qs_sum[0+:ROOM_W]),
      .room_qs_carry(room_qs_carry[0+:ROOM_W]),
      .thresh_ok    (pair_thresh_ok),
      .part_qr      (pair_qr),
      .part_qs      (pair_qs)
  );

  // lane 1 on its own group, once for every case of lane 0
  wire [NUM_CASES-1:0] case_pool_ok;
  wire [NUM_CASES-1:0] case_hdrm_ok;
  wire [NUM_CASES*PART_W-1:0] case_gr;
  wire [NUM_CASES*PART_W-1:0] case_gs;
  wire [NUM_CASES*PART_W-1:0] case_gh;

  generate
    for (kase = 0; kase < NUM_CASES; kase = kase + 1) begin : g_case
      wire fit;
      wire full;
      wire shared_all;
      wire shared_none;
      wire shared_thresh;
      wire shared_pool;

      bv_adm_grp #(
          .NUM_PORTS(NUM_PORTS),
          .NUM_PRIOS(NUM_PRIOS),
          .NUM_CELLS(NUM_CELLS),
          .ROOM_W   (ROOM_W),
          .PART_W   (PART_W)
      ) u_grp1 (
          .len             (len1),
          .lossless        (lossless1),
          .room_gr_sum     (room_gr_sum[ROOM_W+:ROOM_W]),
          .room_gr_carry   (room_gr_carry[ROOM_W+:ROOM_W]),
          .room_gs_sum     (room_gs_sum[ROOM_W+:ROOM_W]),
          .room_gs_carry   (room_gs_carry[ROOM_W+:ROOM_W]),
          .room_gh_sum     (room_gh_sum[ROOM_W+:ROOM_W]),
          .room_gh_carry   (room_gh_carry[ROOM_W+:ROOM_W]),
          .room_us_sum     (case_us_sum[ROOM_W*kase+:ROOM_W]),
          .room_us_carry   (case_us_carry[ROOM_W*kase+:ROOM_W]),
          .room_uh_sum     (case_uh_sum[ROOM_W*kase+:ROOM_W]),
          .room_uh_carry   (case_uh_carry[ROOM_W*kase+:ROOM_W]),
          .room_pools_sum  (case_pools_sum[ROOM_W*kase+:ROOM_W]),
          .room_pools_carry(case_pools_carry[ROOM_W*kase+:ROOM_W]),
          .fit_res         (fit),
          .full_res        (full),
          .pool_ok         (case_pool_ok[kase]),
          .hdrm_ok         (case_hdrm_ok[kase]),
          .shared_all      (shared_all),
          .shared_none     (shared_none),
          .shared_thresh   (shared_thresh),
          .shared_pool     (shared_pool),
          .part_gr         (case_gr[PART_W*kase+:PART_W]),
          .part_gs         (case_gs[PART_W*kase+:PART_W]),
          .part_gh         (case_gh[PART_W*kase+:PART_W])
      );

      // lane 1 needs only the verdict and the split, never its own case
      wire unused_case = &{1'b0, fit, full, shared_all, shared_none, shared_thresh, shared_pool};
    end
  endgenerate

  wire              thresh_ok1;
  wire [PART_W-1:0] qr1;
  wire [PART_W-1:0] qs1;

  bv_adm_que #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PRIOS(NUM_PRIOS),
      .NUM_CELLS(NUM_CELLS),
      .ROOM_W   (ROOM_W),
      .PART_W   (PART_W)
  ) u_que1 (
      .len          (len1),
      .room_qr_sum  (room_qr_sum[ROOM_W+:ROOM_W]),
      .room_qr_carry(room_qr_carry[ROOM_W+:ROOM_W]),
      .room_qs_sum  (room_qs_sum[ROOM_W+:ROOM_W]),
      .room_qs_carry(room_qs_carry[ROOM_W+:ROOM_W]),
      .thresh_ok    (thresh_ok1),
      .part_qr      (qr1),
      .part_qs      (qs1)
  );

  // case of lane 0, one-hot
  wire rem_len0 = !fit0 && full0;
  wire rem_part0 = !fit0 && !full0;
  wire to_shared0 = !lossless0 || shared_all0;
  wire to_thresh0 = lossless0 && shared_thresh0;
  wire to_pool0 = lossless0 && shared_pool0;
  wire to_hdrm0 = lossless0 && shared_none0;

  wire [NUM_CASES-1:0] case_sel;

  assign case_sel[CASE_NONE] = !admit0 || fit0;
  assign case_sel[CASE_SHARED_LEN] = admit0 && rem_len0 && to_shared0;
  assign case_sel[CASE_SHARED_PART] = admit0 && rem_part0 && to_shared0;
  assign case_sel[CASE_THRESH_LEN] = admit0 && rem_len0 && to_thresh0;
  assign case_sel[CASE_THRESH_PART] = admit0 && rem_part0 && to_thresh0;
  assign case_sel[CASE_POOL_LEN] = admit0 && rem_len0 && to_pool0;
  assign case_sel[CASE_POOL_PART] = admit0 && rem_part0 && to_pool0;
  assign case_sel[CASE_HDRM_LEN] = admit0 && rem_len0 && to_hdrm0;
  assign case_sel[CASE_HDRM_PART] = admit0 && rem_part0 && to_hdrm0;

  reg                  own_pool_ok;
  reg                  own_hdrm_ok;
  reg     [PART_W-1:0] own_gs;
  reg     [PART_W-1:0] own_gh;

  integer              idx;

  always @(*) begin
    own_pool_ok = 1'b0;
    own_hdrm_ok = 1'b0;
    own_gs = {PART_W{1'b0}};
    own_gh = {PART_W{1'b0}};
    for (idx = 0; idx < NUM_CASES; idx = idx + 1) begin
      own_pool_ok = own_pool_ok | (case_sel[idx] & case_pool_ok[idx]);
      own_hdrm_ok = own_hdrm_ok | (case_sel[idx] & case_hdrm_ok[idx]);
      own_gs = own_gs | ({PART_W{case_sel[idx]}} & case_gs[PART_W*idx+:PART_W]);
      own_gh = own_gh | ({PART_W{case_sel[idx]}} & case_gh[PART_W*idx+:PART_W]);
    end
  end

  // lane 1
  wire join_grp = admit0 && enq_same_grp_s2;
  wire join_que = admit0 && enq_same_que_s2;

  wire pool_ok1 = join_grp ? pair_pool_ok : own_pool_ok;
  wire hdrm_ok1 = join_grp ? pair_hdrm_ok : own_hdrm_ok;
  wire thresh_ok_sel1 = join_que ? pair_thresh_ok : thresh_ok1;

  wire [PART_W-1:0] gr1 = join_grp ? pair_gr - gr0 : case_gr[0+:PART_W];
  wire [PART_W-1:0] gs1 = join_grp ? pair_gs - gs0 : own_gs;
  wire [PART_W-1:0] gh1 = join_grp ? pair_gh - gh0 : own_gh;
  wire [PART_W-1:0] qr1_sel = join_que ? pair_qr - qr0 : qr1;
  wire [PART_W-1:0] qs1_sel = join_que ? pair_qs - qs0 : qs1;

  wire [REASON_W-1:0] reason1 = lossless1 ? (hdrm_ok1 ? RSN_ADMIT : RSN_DROP_HDRM) :
      !thresh_ok_sel1 ? RSN_DROP_THRESH : !pool_ok1 ? RSN_DROP_POOL : RSN_ADMIT;
  wire admit1 = enq_live_s2[1] && (reason1 == RSN_ADMIT);

  assign enq_admit_s2 = {admit1, admit0};
  assign enq_reason_s2 = {reason1, reason0};
  assign enq_gr_s2 = {gr1[LEN_W-1:0], gr0[LEN_W-1:0]};
  assign enq_gs_s2 = {gs1[LEN_W-1:0], gs0[LEN_W-1:0]};
  assign enq_gh_s2 = {gh1[LEN_W-1:0], gh0[LEN_W-1:0]};
  assign enq_qr_s2 = {qr1_sel[LEN_W-1:0], qr0[LEN_W-1:0]};
  assign enq_qs_s2 = {qs1_sel[LEN_W-1:0], qs0[LEN_W-1:0]};

  // the top bit of a single lane's part is always zero
  wire unused_parts = &{
    1'b0,
    gr1[PART_W-1],
    gr0[PART_W-1],
    gs1[PART_W-1],
    gs0[PART_W-1],
    gh1[PART_W-1],
    gh0[PART_W-1],
    qr1_sel[PART_W-1],
    qr0[PART_W-1],
    qs1_sel[PART_W-1],
    qs0[PART_W-1]
  };

  // the pair split needs no case of its own, and the reserve part is the same in every case
  wire unused_pair = &{
    1'b0,
    pair_fit,
    pair_full,
    pair_shared_all,
    pair_shared_none,
    pair_shared_thresh,
    pair_shared_pool,
    case_gr[NUM_CASES*PART_W-1:PART_W]
  };

endmodule
