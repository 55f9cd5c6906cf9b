module bv_adm_rls_contract #(
    parameter ROOM_W = 13,
    parameter PART_W = 7,
    parameter ASSUME = 0
) (
    rel_len_s2,
    rel_len_pair_s2,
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
    rel_fine_s2,
    rel_count_err_s2,
    rel_gr_s2,
    rel_gs_s2,
    rel_gh_s2,
    rel_qr_s2,
    rel_qs_s2
);

  localparam LEN_W = 6;

  input wire [2*LEN_W-1:0] rel_len_s2;
  input wire [PART_W-1:0] rel_len_pair_s2;
  input wire [2-1:0] rel_live_s2;
  input wire [2*ROOM_W-1:0] rel_cnt_gt_s2;
  input wire [2*ROOM_W-1:0] rel_cnt_gh_s2;
  input wire [2*ROOM_W-1:0] rel_cnt_gs_s2;
  input wire [2*ROOM_W-1:0] rel_cnt_qt_s2;
  input wire [2*ROOM_W-1:0] rel_cnt_qs_s2;
  input wire [8-1:0] rel_grp_match_s2;
  input wire [8-1:0] rel_que_match_s2;
  input wire rel_same_grp_s2;
  input wire rel_same_que_s2;
  input wire [2-1:0] prev_enq_eff;
  input wire [2*LEN_W-1:0] prev_enq_len;
  input wire [2*LEN_W-1:0] prev_enq_gs;
  input wire [2*LEN_W-1:0] prev_enq_gh;
  input wire [2*LEN_W-1:0] prev_enq_qs;
  input wire [2-1:0] prev_rel_eff;
  input wire [2*LEN_W-1:0] prev_rel_len;
  input wire [2*LEN_W-1:0] prev_rel_gs;
  input wire [2*LEN_W-1:0] prev_rel_gh;
  input wire [2*LEN_W-1:0] prev_rel_qs;
  input wire [2-1:0] rel_fine_s2;
  input wire [2-1:0] rel_count_err_s2;
  input wire [2*LEN_W-1:0] rel_gr_s2;
  input wire [2*LEN_W-1:0] rel_gs_s2;
  input wire [2*LEN_W-1:0] rel_gh_s2;
  input wire [2*LEN_W-1:0] rel_qr_s2;
  input wire [2*LEN_W-1:0] rel_qs_s2;

  wire [1:0] spec_counts_valid;
  wire [1:0] spec_fine;
  wire [2*LEN_W-1:0] spec_gr;
  wire [2*LEN_W-1:0] spec_gs;
  wire [2*LEN_W-1:0] spec_gh;
  wire [2*LEN_W-1:0] spec_qr;
  wire [2*LEN_W-1:0] spec_qs;

  bv_adm_rls_spec #(
      .ROOM_W(ROOM_W)
  ) u_spec (
      .rel_len_s2       (rel_len_s2),
      .rel_live_s2      (rel_live_s2),
      .rel_cnt_gt_s2    (rel_cnt_gt_s2),
      .rel_cnt_gh_s2    (rel_cnt_gh_s2),
      .rel_cnt_gs_s2    (rel_cnt_gs_s2),
      .rel_cnt_qt_s2    (rel_cnt_qt_s2),
      .rel_cnt_qs_s2    (rel_cnt_qs_s2),
      .rel_grp_match_s2 (rel_grp_match_s2),
      .rel_que_match_s2 (rel_que_match_s2),
      .rel_same_grp_s2  (rel_same_grp_s2),
      .rel_same_que_s2  (rel_same_que_s2),
      .prev_enq_eff     (prev_enq_eff),
      .prev_enq_len     (prev_enq_len),
      .prev_enq_gs      (prev_enq_gs),
      .prev_enq_gh      (prev_enq_gh),
      .prev_enq_qs      (prev_enq_qs),
      .prev_rel_eff     (prev_rel_eff),
      .prev_rel_len     (prev_rel_len),
      .prev_rel_gs      (prev_rel_gs),
      .prev_rel_gh      (prev_rel_gh),
      .prev_rel_qs      (prev_rel_qs),
      .spec_counts_valid(spec_counts_valid),
      .spec_fine        (spec_fine),
      .spec_gr          (spec_gr),
      .spec_gs          (spec_gs),
      .spec_gh          (spec_gh),
      .spec_qr          (spec_qr),
      .spec_qs          (spec_qs)
  );

  // counts within the S1 saturation window, and not negative once forwarded
  function automatic in_window;
    input [ROOM_W-1:0] count;
    begin
      in_window = $signed(count) >= 0 && $signed(count) <= 256;
    end
  endfunction

  reg in_domain;
  reg holds;

  always @(*) begin
    in_domain = rel_live_s2 != 2'b11 || rel_len_pair_s2 ==
        {1'b0, rel_len_s2[0+:LEN_W]} + {1'b0, rel_len_s2[LEN_W+:LEN_W]};
    holds = 1'b1;
    for (int lane = 0; lane < 2; lane++) begin
      in_domain = in_domain && (!rel_live_s2[lane] || (spec_counts_valid[lane] &&
          in_window(rel_cnt_gt_s2[ROOM_W*lane+:ROOM_W]) &&
          in_window(rel_cnt_gh_s2[ROOM_W*lane+:ROOM_W]) &&
          in_window(rel_cnt_gs_s2[ROOM_W*lane+:ROOM_W]) &&
          in_window(rel_cnt_qt_s2[ROOM_W*lane+:ROOM_W]) &&
          in_window(rel_cnt_qs_s2[ROOM_W*lane+:ROOM_W]) &&
          rel_len_s2[LEN_W*lane+:LEN_W] != 0));
      holds = holds && rel_fine_s2[lane] == spec_fine[lane] &&
          rel_count_err_s2[lane] == (rel_live_s2[lane] && !spec_fine[lane]) &&
          (!spec_fine[lane] || (rel_gr_s2[LEN_W*lane+:LEN_W] == spec_gr[LEN_W*lane+:LEN_W] &&
          rel_gs_s2[LEN_W*lane+:LEN_W] == spec_gs[LEN_W*lane+:LEN_W] &&
          rel_gh_s2[LEN_W*lane+:LEN_W] == spec_gh[LEN_W*lane+:LEN_W] &&
          rel_qr_s2[LEN_W*lane+:LEN_W] == spec_qr[LEN_W*lane+:LEN_W] &&
          rel_qs_s2[LEN_W*lane+:LEN_W] == spec_qs[LEN_W*lane+:LEN_W]));
    end
  end

  // count checks and returns of the interface specification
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
