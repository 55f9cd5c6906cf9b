module bv_adm_que #(
    parameter NUM_PORTS = 4,
    parameter NUM_PRIOS = 8,
    parameter NUM_CELLS = 16384,
    parameter ROOM_W = 13,
    parameter PART_W = 7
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

  `include "bv_defs.vh"
  `include "bv_widths.vh"

  input wire [PART_W-1:0] len;
  input wire [ROOM_W-1:0] room_qr_sum;
  input wire [ROOM_W-1:0] room_qr_carry;
  input wire [ROOM_W-1:0] room_qs_sum;
  input wire [ROOM_W-1:0] room_qs_carry;
  output wire thresh_ok;
  output wire [PART_W-1:0] part_qr;
  output wire [PART_W-1:0] part_qs;

  localparam [ROOM_W-1:0] ALL_ONES = {ROOM_W{1'b1}};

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

  // len <= p, as len + ~p_sum + ~p_carry + 1 < 0
  function len_le;
    input [ROOM_W-1:0] len_value;
    input [ROOM_W-1:0] p_sum;
    input [ROOM_W-1:0] p_carry;
    reg [ROOM_W-1:0] red_sum;
    reg [ROOM_W-1:0] red_carry;
    reg [ROOM_W-1:0] total;
    begin
      {red_carry, red_sum} = csa(len_value, ~p_sum, ~p_carry, 1'b1);
      total = red_sum + red_carry;
      len_le = total[ROOM_W-1];
    end
  endfunction

  wire [ROOM_W-1:0] len_ext = {{(ROOM_W - PART_W) {1'b0}}, len};

  wire [ROOM_W-1:0] full_sum;
  wire [ROOM_W-1:0] full_carry;
  wire [ROOM_W-1:0] qr_qs_mid_sum;
  wire [ROOM_W-1:0] qr_qs_mid_carry;
  wire [ROOM_W-1:0] qr_qs_sum;
  wire [ROOM_W-1:0] qr_qs_carry;
  wire [ROOM_W-1:0] full_total;

  assign {full_carry, full_sum} = csa(room_qr_sum, room_qr_carry, ALL_ONES, 1'b0);
  assign full_total = full_sum + full_carry;
  assign {qr_qs_mid_carry, qr_qs_mid_sum} = csa(room_qr_sum, room_qr_carry, room_qs_sum, 1'b0);
  assign {qr_qs_carry, qr_qs_sum} = csa(qr_qs_mid_sum, qr_qs_mid_carry, room_qs_carry, 1'b0);

  // reserve, then e = len (full reserve) or len - room_qr against room_qs
  wire fit_res = len_le(len_ext, room_qr_sum, room_qr_carry);
  wire full_res = full_total[ROOM_W-1];
  wire len_le_qs = len_le(len_ext, room_qs_sum, room_qs_carry);
  wire part_le_qs = len_le(len_ext, qr_qs_sum, qr_qs_carry);

  assign thresh_ok = fit_res || (full_res ? len_le_qs : part_le_qs);

  wire [PART_W-1:0] room_qr_value = room_qr_sum[PART_W-1:0] + room_qr_carry[PART_W-1:0];

  reg  [PART_W-1:0] shared;

  always @(*) begin
    if (fit_res) begin
      shared = {PART_W{1'b0}};
    end else if (full_res) begin
      shared = len;
    end else begin
      shared = len - room_qr_value;
    end
  end

  assign part_qr = len - shared;
  assign part_qs = shared;

endmodule
