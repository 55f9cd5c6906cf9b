module bv_adm_rls_spec #(
    parameter ROOM_W = 13
) (
    rel_len_s2,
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
    spec_counts_valid,
    spec_fine,
    spec_gr,
    spec_gs,
    spec_gh,
    spec_qr,
    spec_qs
);

  localparam LEN_W = 6;
  localparam VAL_W = 16;
  localparam signed [VAL_W-1:0] COUNT_MAX = 1023;

  input wire [2*LEN_W-1:0] rel_len_s2;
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
  output wire [1:0] spec_counts_valid;
  output wire [1:0] spec_fine;
  output wire [2*LEN_W-1:0] spec_gr;
  output wire [2*LEN_W-1:0] spec_gs;
  output wire [2*LEN_W-1:0] spec_gh;
  output wire [2*LEN_W-1:0] spec_qr;
  output wire [2*LEN_W-1:0] spec_qs;

  function automatic signed [VAL_W-1:0] part;
    input [LEN_W-1:0] cells;
    input enable;
    begin
      part = enable ? {{(VAL_W - LEN_W) {1'b0}}, cells} : {VAL_W{1'b0}};
    end
  endfunction

  // count plus the charges and less the returns of the previous batch that hit it
  function automatic signed [VAL_W-1:0] forward;
    input [ROOM_W-1:0] count;
    input [3:0] hit;
    input [2*LEN_W-1:0] charge;
    input [2*LEN_W-1:0] ret;
    begin
      forward = {{(VAL_W - ROOM_W) {count[ROOM_W-1]}}, count} + part(charge[0+:LEN_W], hit[0]) +
          part(charge[LEN_W+:LEN_W], hit[1]) - part(ret[0+:LEN_W], hit[2]) -
          part(ret[LEN_W+:LEN_W], hit[3]);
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

  wire [3:0] prev_eff = {prev_rel_eff, prev_enq_eff};

  reg signed [VAL_W-1:0] gt_count[0:1];
  reg signed [VAL_W-1:0] gh_count[0:1];
  reg signed [VAL_W-1:0] gs_count[0:1];
  reg signed [VAL_W-1:0] qt_count[0:1];
  reg signed [VAL_W-1:0] qs_count[0:1];
  reg signed [VAL_W-1:0] len[0:1];
  reg signed [VAL_W-1:0] take_gh[0:1];
  reg signed [VAL_W-1:0] take_gs[0:1];
  reg signed [VAL_W-1:0] take_gr[0:1];
  reg signed [VAL_W-1:0] take_qs[0:1];
  reg signed [VAL_W-1:0] take_qr[0:1];
  reg [1:0] fine;
  reg [1:0] counts_valid;

  // returns go to headroom, then shared, then reserve
  always @(*) begin
    for (int lane = 0; lane < 2; lane++) begin
      gt_count[lane] = forward(
          rel_cnt_gt_s2[ROOM_W*lane+:ROOM_W], rel_grp_match_s2[4*lane+:4] & prev_eff, prev_enq_len,
          prev_rel_len
      );
      gh_count[lane] = forward(
          rel_cnt_gh_s2[ROOM_W*lane+:ROOM_W], rel_grp_match_s2[4*lane+:4] & prev_eff, prev_enq_gh,
          prev_rel_gh
      );
      gs_count[lane] = forward(
          rel_cnt_gs_s2[ROOM_W*lane+:ROOM_W], rel_grp_match_s2[4*lane+:4] & prev_eff, prev_enq_gs,
          prev_rel_gs
      );
      qt_count[lane] = forward(
          rel_cnt_qt_s2[ROOM_W*lane+:ROOM_W], rel_que_match_s2[4*lane+:4] & prev_eff, prev_enq_len,
          prev_rel_len
      );
      qs_count[lane] = forward(
          rel_cnt_qs_s2[ROOM_W*lane+:ROOM_W], rel_que_match_s2[4*lane+:4] & prev_eff, prev_enq_qs,
          prev_rel_qs
      );
      counts_valid[lane] = in_range(gt_count[lane]) && in_range(gh_count[lane]) &&
          in_range(gs_count[lane]) && in_range(qt_count[lane]) && in_range(qs_count[lane]);
      len[lane] = part(rel_len_s2[LEN_W*lane+:LEN_W], 1'b1);
    end

    // lane 1 sees what a fine lane 0 returned
    for (int lane = 0; lane < 2; lane++) begin
      if (lane == 1 && fine[0] && rel_same_grp_s2) begin
        gt_count[1] = gt_count[0] - len[0];
        gh_count[1] = gh_count[0] - take_gh[0];
        gs_count[1] = gs_count[0] - take_gs[0];
      end
      if (lane == 1 && fine[0] && rel_same_que_s2) begin
        qt_count[1] = qt_count[0] - len[0];
        qs_count[1] = qs_count[0] - take_qs[0];
      end
      fine[lane] = rel_live_s2[lane] && len[lane] <= gt_count[lane] && len[lane] <= qt_count[lane];
      take_gh[lane] = smaller(len[lane], gh_count[lane]);
      take_gs[lane] = smaller(len[lane] - take_gh[lane], gs_count[lane]);
      take_gr[lane] = len[lane] - take_gh[lane] - take_gs[lane];
      take_qs[lane] = smaller(len[lane], qs_count[lane]);
      take_qr[lane] = len[lane] - take_qs[lane];
    end
  end

  assign spec_counts_valid = counts_valid;
  assign spec_fine = fine;
  assign spec_gr = {take_gr[1][LEN_W-1:0], take_gr[0][LEN_W-1:0]};
  assign spec_gs = {take_gs[1][LEN_W-1:0], take_gs[0][LEN_W-1:0]};
  assign spec_gh = {take_gh[1][LEN_W-1:0], take_gh[0][LEN_W-1:0]};
  assign spec_qr = {take_qr[1][LEN_W-1:0], take_qr[0][LEN_W-1:0]};
  assign spec_qs = {take_qs[1][LEN_W-1:0], take_qs[0][LEN_W-1:0]};

endmodule
