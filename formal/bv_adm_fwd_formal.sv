module bv_adm_fwd_formal (
    base,
    add0,
    add1,
    sub0,
    sub1
);

  localparam ROOM_W = 13;
  localparam LEN_W = 6;

  input wire [ROOM_W-1:0] base;
  input wire [LEN_W-1:0] add0;
  input wire [LEN_W-1:0] add1;
  input wire [LEN_W-1:0] sub0;
  input wire [LEN_W-1:0] sub1;

  wire [ROOM_W-1:0] sum;
  wire [ROOM_W-1:0] carry;

  bv_adm_fwd #(
      .ROOM_W(ROOM_W)
  ) u_fwd (
      .base (base),
      .add0 (add0),
      .add1 (add1),
      .sub0 (sub0),
      .sub1 (sub1),
      .sum  (sum),
      .carry(carry)
  );

  bv_adm_fwd_contract #(
      .ROOM_W(ROOM_W),
      .ASSUME(0)
  ) u_contract (
      .base (base),
      .add0 (add0),
      .add1 (add1),
      .sub0 (sub0),
      .sub1 (sub1),
      .sum  (sum),
      .carry(carry)
  );

endmodule
