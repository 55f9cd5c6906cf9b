module bv_adm_ret_contract #(
    parameter ROOM_W = 13,
    parameter PART_W = 7,
    parameter ASSUME = 0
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

  localparam VAL_W = 16;
  localparam signed [VAL_W-1:0] COUNT_MAX = 1023;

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
  input wire grp_ok;
  input wire que_ok;
  input wire [PART_W-1:0] part_gr;
  input wire [PART_W-1:0] part_gs;
  input wire [PART_W-1:0] part_gh;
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

  function automatic signed [VAL_W-1:0] smaller;
    input signed [VAL_W-1:0] first;
    input signed [VAL_W-1:0] second;
    begin
      smaller = (first < second) ? first : second;
    end
  endfunction

  function automatic in_range;
    input signed [VAL_W-1:0] count;
    begin
      in_range = count >= 0 && count <= COUNT_MAX;
    end
  endfunction

  wire signed [VAL_W-1:0] gt_count = value(cnt_gt_sum, cnt_gt_carry);
  wire signed [VAL_W-1:0] gh_count = value(cnt_gh_sum, cnt_gh_carry);
  wire signed [VAL_W-1:0] gs_count = value(cnt_gs_sum, cnt_gs_carry);
  wire signed [VAL_W-1:0] qt_count = value(cnt_qt_sum, cnt_qt_carry);
  wire signed [VAL_W-1:0] qs_count = value(cnt_qs_sum, cnt_qs_carry);
  wire signed [VAL_W-1:0] cells = {{(VAL_W - PART_W) {1'b0}}, len};

  wire in_domain = len != 0 && in_range(gt_count) && in_range(gh_count) && in_range(gs_count) &&
      in_range(qt_count) && in_range(qs_count);

  // headroom first, then shared, then reserve
  wire signed [VAL_W-1:0] spec_gh = smaller(cells, gh_count);
  wire signed [VAL_W-1:0] spec_gs = smaller(cells - spec_gh, gs_count);
  wire signed [VAL_W-1:0] spec_gr = cells - spec_gh - spec_gs;
  wire signed [VAL_W-1:0] spec_qs = smaller(cells, qs_count);
  wire signed [VAL_W-1:0] spec_qr = cells - spec_qs;

  wire holds = grp_ok == (cells <= gt_count) && que_ok == (cells <= qt_count) &&
      part_gr == spec_gr[PART_W-1:0] && part_gs == spec_gs[PART_W-1:0] &&
      part_gh == spec_gh[PART_W-1:0] && part_qr == spec_qr[PART_W-1:0] &&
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
