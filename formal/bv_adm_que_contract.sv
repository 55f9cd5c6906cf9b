module bv_adm_que_contract #(
    parameter ROOM_W = 13,
    parameter PART_W = 7,
    parameter ASSUME = 0
) (
    len,
    room_qr_sum,
    room_qr_carry,
    room_qs_sum,
    room_qs_carry,
    thresh_ok,
    part_qr,
    part_qs
);

  localparam VAL_W = 16;
  localparam signed [VAL_W-1:0] ROOM_MIN = -1024;
  localparam signed [VAL_W-1:0] ROOM_MAX = 1023;

  input wire [PART_W-1:0] len;
  input wire [ROOM_W-1:0] room_qr_sum;
  input wire [ROOM_W-1:0] room_qr_carry;
  input wire [ROOM_W-1:0] room_qs_sum;
  input wire [ROOM_W-1:0] room_qs_carry;
  input wire thresh_ok;
  input wire [PART_W-1:0] part_qr;
  input wire [PART_W-1:0] part_qs;

  function automatic signed [VAL_W-1:0] value;
    input [ROOM_W-1:0] sum;
    input [ROOM_W-1:0] carry;
    reg [ROOM_W-1:0] total;
    begin
      total = sum + carry;
      value = {{(VAL_W - ROOM_W) {total[ROOM_W-1]}}, total};
    end
  endfunction

  wire signed [VAL_W-1:0] qr_room = value(room_qr_sum, room_qr_carry);
  wire signed [VAL_W-1:0] qs_room = value(room_qs_sum, room_qs_carry);
  wire signed [VAL_W-1:0] cells = {{(VAL_W - PART_W) {1'b0}}, len};

  wire in_domain = len != 0 && qr_room >= ROOM_MIN && qr_room <= ROOM_MAX &&
      qs_room >= ROOM_MIN && qs_room <= ROOM_MAX;

  // queue reserve first, the rest is checked against the threshold room
  wire signed [VAL_W-1:0] spec_qr = (qr_room < 0) ? {VAL_W{1'b0}} :
      (cells < qr_room) ? cells : qr_room;
  wire signed [VAL_W-1:0] spec_qs = cells - spec_qr;
  wire spec_thresh_ok = spec_qs == 0 || spec_qs <= qs_room;

  wire holds = thresh_ok == spec_thresh_ok && part_qr == spec_qr[PART_W-1:0] &&
      part_qs == spec_qs[PART_W-1:0];

  generate
    if (ASSUME) begin : g_assume
      always @(*) begin
        assume (!in_domain || holds);
      end
    end else begin : g_assert
      always @(*) begin
        assert (!in_domain || holds);
      end
    end
  endgenerate

endmodule
