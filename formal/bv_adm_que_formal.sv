module bv_adm_que_formal (
    len,
    room_qr_sum,
    room_qr_carry,
    room_qs_sum,
    room_qs_carry
);

  localparam ROOM_W = 13;
  localparam PART_W = 7;

  input wire [PART_W-1:0] len;
  input wire [ROOM_W-1:0] room_qr_sum;
  input wire [ROOM_W-1:0] room_qr_carry;
  input wire [ROOM_W-1:0] room_qs_sum;
  input wire [ROOM_W-1:0] room_qs_carry;

  wire thresh_ok;
  wire [PART_W-1:0] part_qr;
  wire [PART_W-1:0] part_qs;

  bv_adm_que #(
      .ROOM_W(ROOM_W),
      .PART_W(PART_W)
  ) u_que (
      .len          (len),
      .room_qr_sum  (room_qr_sum),
      .room_qr_carry(room_qr_carry),
      .room_qs_sum  (room_qs_sum),
      .room_qs_carry(room_qs_carry),
      .thresh_ok    (thresh_ok),
      .part_qr      (part_qr),
      .part_qs      (part_qs)
  );

  bv_adm_que_contract #(
      .ROOM_W(ROOM_W),
      .PART_W(PART_W),
      .ASSUME(0)
  ) u_contract (
      .len          (len),
      .room_qr_sum  (room_qr_sum),
      .room_qr_carry(room_qr_carry),
      .room_qs_sum  (room_qs_sum),
      .room_qs_carry(room_qs_carry),
      .thresh_ok    (thresh_ok),
      .part_qr      (part_qr),
      .part_qs      (part_qs)
  );

endmodule
