`ifndef GRP_TERM
`define GRP_TERM -1
`endif

module bv_adm_grp_formal (
    len,
    lossless,
    room_gr_sum,
    room_gr_carry,
    room_gs_sum,
    room_gs_carry,
    room_gh_sum,
    room_gh_carry,
    room_us_sum,
    room_us_carry,
    room_uh_sum,
    room_uh_carry,
    room_pools_sum,
    room_pools_carry
);

  localparam ROOM_W = 13;
  localparam PART_W = 7;

  input wire [PART_W-1:0] len;
  input wire lossless;
  input wire [ROOM_W-1:0] room_gr_sum;
  input wire [ROOM_W-1:0] room_gr_carry;
  input wire [ROOM_W-1:0] room_gs_sum;
  input wire [ROOM_W-1:0] room_gs_carry;
  input wire [ROOM_W-1:0] room_gh_sum;
  input wire [ROOM_W-1:0] room_gh_carry;
  input wire [ROOM_W-1:0] room_us_sum;
  input wire [ROOM_W-1:0] room_us_carry;
  input wire [ROOM_W-1:0] room_uh_sum;
  input wire [ROOM_W-1:0] room_uh_carry;
  input wire [ROOM_W-1:0] room_pools_sum;
  input wire [ROOM_W-1:0] room_pools_carry;

  wire fit_res;
  wire full_res;
  wire pool_ok;
  wire hdrm_ok;
  wire shared_all;
  wire shared_none;
  wire shared_thresh;
  wire shared_pool;
  wire [PART_W-1:0] part_gr;
  wire [PART_W-1:0] part_gs;
  wire [PART_W-1:0] part_gh;

  bv_adm_grp #(
      .ROOM_W(ROOM_W),
      .PART_W(PART_W)
  ) u_grp (
      .len             (len),
      .lossless        (lossless),
      .room_gr_sum     (room_gr_sum),
      .room_gr_carry   (room_gr_carry),
      .room_gs_sum     (room_gs_sum),
      .room_gs_carry   (room_gs_carry),
      .room_gh_sum     (room_gh_sum),
      .room_gh_carry   (room_gh_carry),
      .room_us_sum     (room_us_sum),
      .room_us_carry   (room_us_carry),
      .room_uh_sum     (room_uh_sum),
      .room_uh_carry   (room_uh_carry),
      .room_pools_sum  (room_pools_sum),
      .room_pools_carry(room_pools_carry),
      .fit_res         (fit_res),
      .full_res        (full_res),
      .pool_ok         (pool_ok),
      .hdrm_ok         (hdrm_ok),
      .shared_all      (shared_all),
      .shared_none     (shared_none),
      .shared_thresh   (shared_thresh),
      .shared_pool     (shared_pool),
      .part_gr         (part_gr),
      .part_gs         (part_gs),
      .part_gh         (part_gh)
  );

  bv_adm_grp_contract #(
      .ROOM_W(ROOM_W),
      .PART_W(PART_W),
      .ASSUME(0),
      .TERM  (`GRP_TERM)
  ) u_contract (
      .len             (len),
      .lossless        (lossless),
      .room_gr_sum     (room_gr_sum),
      .room_gr_carry   (room_gr_carry),
      .room_gs_sum     (room_gs_sum),
      .room_gs_carry   (room_gs_carry),
      .room_gh_sum     (room_gh_sum),
      .room_gh_carry   (room_gh_carry),
      .room_us_sum     (room_us_sum),
      .room_us_carry   (room_us_carry),
      .room_uh_sum     (room_uh_sum),
      .room_uh_carry   (room_uh_carry),
      .room_pools_sum  (room_pools_sum),
      .room_pools_carry(room_pools_carry),
      .fit_res         (fit_res),
      .full_res        (full_res),
      .pool_ok         (pool_ok),
      .hdrm_ok         (hdrm_ok),
      .shared_all      (shared_all),
      .shared_none     (shared_none),
      .shared_thresh   (shared_thresh),
      .shared_pool     (shared_pool),
      .part_gr         (part_gr),
      .part_gs         (part_gs),
      .part_gh         (part_gh)
  );

`ifdef GRP_CASE
  // one case of the shared split and the reserve per task, together they cover every input
  wire [1:0] shared_case = u_grp.shared_all ? 2'd0 : u_grp.shared_none ? 2'd1 :
      u_grp.shared_thresh ? 2'd2 : 2'd3;

  always @(*) begin
    assume ({shared_case, u_grp.rem_len} == `GRP_CASE);
  end
`endif

`ifdef GRP_SPLIT
  // the pool case of a part taken from the reserve, split again by its two headroom compares
  always @(*) begin
    assume ({u_grp.pool_part_gh, u_grp.pool_part_uh} == `GRP_SPLIT);
  end
`endif

endmodule
