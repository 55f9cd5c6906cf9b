module bv_adm_ret #(
    parameter NUM_PORTS = 4,
    parameter NUM_PRIOS = 8,
    parameter NUM_CELLS = 16384,
    parameter ROOM_W = 13,
    parameter PART_W = 7
) (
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
    cnt_qs_carry,
    grp_ok,
    que_ok,
    part_gr,
    part_gs,
    part_gh,
    part_qr,
    part_qs
);

  `include "bv_defs.vh"
  `include "bv_widths.vh"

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
  output wire grp_ok;
  output wire que_ok;
  output wire [PART_W-1:0] part_gr;
  output wire [PART_W-1:0] part_gs;
  output wire [PART_W-1:0] part_gh;
  output wire [PART_W-1:0] part_qr;
  output wire [PART_W-1:0] part_qs;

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

  wire [ROOM_W-1:0] gh_gs_mid_sum;
  wire [ROOM_W-1:0] gh_gs_mid_carry;
  wire [ROOM_W-1:0] gh_gs_sum;
  wire [ROOM_W-1:0] gh_gs_carry;

  assign {gh_gs_mid_carry, gh_gs_mid_sum} = csa(cnt_gh_sum, cnt_gh_carry, cnt_gs_sum, 1'b0);
  assign {gh_gs_carry, gh_gs_sum} = csa(gh_gs_mid_sum, gh_gs_mid_carry, cnt_gs_carry, 1'b0);

  // count check
  assign grp_ok = len_le(len_ext, cnt_gt_sum, cnt_gt_carry);
  assign que_ok = len_le(len_ext, cnt_qt_sum, cnt_qt_carry);

  // return order: headroom, shared, reserve and shared, reserve
  wire gh_all = len_le(len_ext, cnt_gh_sum, cnt_gh_carry);
  wire gh_gs_all = len_le(len_ext, gh_gs_sum, gh_gs_carry);
  wire qs_all = len_le(len_ext, cnt_qs_sum, cnt_qs_carry);

  wire [PART_W-1:0] gh_value = cnt_gh_sum[PART_W-1:0] + cnt_gh_carry[PART_W-1:0];
  wire [PART_W-1:0] gs_value = cnt_gs_sum[PART_W-1:0] + cnt_gs_carry[PART_W-1:0];
  wire [PART_W-1:0] qs_value = cnt_qs_sum[PART_W-1:0] + cnt_qs_carry[PART_W-1:0];

  reg [PART_W-1:0] take_gs;

  always @(*) begin
    if (gh_all) begin
      take_gs = {PART_W{1'b0}};
    end else if (gh_gs_all) begin
      take_gs = len - gh_value;
    end else begin
      take_gs = gs_value;
    end
  end

  assign part_gh = gh_all ? len : gh_value;
  assign part_gs = take_gs;
  assign part_gr = len - part_gh - take_gs;
  assign part_qs = qs_all ? len : qs_value;
  assign part_qr = len - part_qs;

endmodule
