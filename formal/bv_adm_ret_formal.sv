module bv_adm_ret_formal (
    len,
    cnt_gt_sum,
    cnt_gt_carry,
    cnt_gh_sum,
    cnt_gh_carry,
    cnt_gs_sum,
    cnt_gs_carry,
    cnt_qt_sum,
    cnt_qt_carry,
    cnt_qs_sum,
    cnt_qs_carry
);

  localparam ROOM_W = 13;
  localparam PART_W = 7;

  input wire [PART_W-1:0] len;
  input wire [ROOM_W-1:0] cnt_gt_sum;
  input wire [ROOM_W-1:0] cnt_gt_carry;
  input wire [ROOM_W-1:0] cnt_gh_sum;
  input wire [ROOM_W-1:0] cnt_gh_carry;
  input wire [ROOM_W-1:0] cnt_gs_sum;
  input wire [ROOM_W-1:0] cnt_gs_carry;
  input wire [ROOM_W-1:0] cnt_qt_sum;
  input wire [ROOM_W-1:0] cnt_qt_carry;
  input wire [ROOM_W-1:0] cnt_qs_sum;
  input wire [ROOM_W-1:0] cnt_qs_carry;

  wire grp_ok;
  wire que_ok;
  wire [PART_W-1:0] part_gr;
  wire [PART_W-1:0] part_gs;
  wire [PART_W-1:0] part_gh;
  wire [PART_W-1:0] part_qr;
  wire [PART_W-1:0] part_qs;

  bv_adm_ret #(
      .ROOM_W(ROOM_W),
      .PART_W(PART_W)
  ) u_ret (
      .len         (len),
      .cnt_gt_sum  (cnt_gt_sum),
      .cnt_gt_carry(cnt_gt_carry),
      .cnt_gh_sum  (cnt_gh_sum),
      .cnt_gh_carry(cnt_gh_carry),
      .cnt_gs_sum  (cnt_gs_sum),
      .cnt_gs_carry(cnt_gs_carry),
      .cnt_qt_sum  (cnt_qt_sum),
      .cnt_qt_carry(cnt_qt_carry),
      .cnt_qs_sum  (cnt_qs_sum),
      .cnt_qs_carry(cnt_qs_carry),
      .grp_ok      (grp_ok),
      .que_ok      (que_ok),
      .part_gr     (part_gr),
      .part_gs     (part_gs),
      .part_gh     (part_gh),
      .part_qr     (part_qr),
      .part_qs     (part_qs)
  );

  bv_adm_ret_contract #(
      .ROOM_W(ROOM_W),
      .PART_W(PART_W),
      .ASSUME(0)
  ) u_contract (
      .len         (len),
      .cnt_gt_sum  (cnt_gt_sum),
      .cnt_gt_carry(cnt_gt_carry),
      .cnt_gh_sum  (cnt_gh_sum),
      .cnt_gh_carry(cnt_gh_carry),
      .cnt_gs_sum  (cnt_gs_sum),
      .cnt_gs_carry(cnt_gs_carry),
      .cnt_qt_sum  (cnt_qt_sum),
      .cnt_qt_carry(cnt_qt_carry),
      .cnt_qs_sum  (cnt_qs_sum),
      .cnt_qs_carry(cnt_qs_carry),
      .grp_ok      (grp_ok),
      .que_ok      (que_ok),
      .part_gr     (part_gr),
      .part_gs     (part_gs),
      .part_gh     (part_gh),
      .part_qr     (part_qr),
      .part_qs     (part_qs)
  );

endmodule
