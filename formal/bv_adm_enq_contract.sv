module bv_adm_enq_contract #(
    parameter ROOM_W = 13,
    parameter PART_W = 7,
    parameter ASSUME = 0,
    parameter TERM   = -1
) (
    enq_len_s2,
    enq_len_pair_s2,
    enq_live_s2,
    enq_lossless_s2,
    enq_room_gr_s2,
    enq_room_gs_s2,
    enq_room_gh_s2,
    enq_room_qr_s2,
    enq_room_qs_s2,
    pool_room_us_s2,
    pool_room_uh_s2,
    enq_grp_match_s2,
    enq_que_match_s2,
    enq_same_grp_s2,
    enq_same_que_s2,
    prev_enq_eff,
    prev_enq_gr,
    prev_enq_gs,
    prev_enq_gh,
    prev_enq_qr,
    prev_enq_qs,
    prev_rel_eff,
    prev_rel_gr,
    prev_rel_gs,
    prev_rel_gh,
    prev_rel_qr,
    prev_rel_qs,
    enq_admit_s2,
    enq_reason_s2,
    enq_gr_s2,
    enq_gs_s2,
    enq_gh_s2,
    enq_qr_s2,
    enq_qs_s2
);

  localparam LEN_W = 6;
  localparam REASON_W = 3;
  localparam VAL_W = 16;
  localparam NUM_TERMS = 4;

  localparam [REASON_W-1:0] RSN_ADMIT = 3'd0;

  input wire [2*LEN_W-1:0] enq_len_s2;
  input wire [PART_W-1:0] enq_len_pair_s2;
  input wire [1:0] enq_live_s2;
  input wire [1:0] enq_lossless_s2;
  input wire [2*ROOM_W-1:0] enq_room_gr_s2;
  input wire [2*ROOM_W-1:0] enq_room_gs_s2;
  input wire [2*ROOM_W-1:0] enq_room_gh_s2;
  input wire [2*ROOM_W-1:0] enq_room_qr_s2;
  input wire [2*ROOM_W-1:0] enq_room_qs_s2;
  input wire [ROOM_W-1:0] pool_room_us_s2;
  input wire [ROOM_W-1:0] pool_room_uh_s2;
  input wire [7:0] enq_grp_match_s2;
  input wire [7:0] enq_que_match_s2;
  input wire enq_same_grp_s2;
  input wire enq_same_que_s2;
  input wire [1:0] prev_enq_eff;
  input wire [2*LEN_W-1:0] prev_enq_gr;
  input wire [2*LEN_W-1:0] prev_enq_gs;
  input wire [2*LEN_W-1:0] prev_enq_gh;
  input wire [2*LEN_W-1:0] prev_enq_qr;
  input wire [2*LEN_W-1:0] prev_enq_qs;
  input wire [1:0] prev_rel_eff;
  input wire [2*LEN_W-1:0] prev_rel_gr;
  input wire [2*LEN_W-1:0] prev_rel_gs;
  input wire [2*LEN_W-1:0] prev_rel_gh;
  input wire [2*LEN_W-1:0] prev_rel_qr;
  input wire [2*LEN_W-1:0] prev_rel_qs;
  input wire [1:0] enq_admit_s2;
  input wire [2*REASON_W-1:0] enq_reason_s2;
  input wire [2*LEN_W-1:0] enq_gr_s2;
  input wire [2*LEN_W-1:0] enq_gs_s2;
  input wire [2*LEN_W-1:0] enq_gh_s2;
  input wire [2*LEN_W-1:0] enq_qr_s2;
  input wire [2*LEN_W-1:0] enq_qs_s2;

  wire [2*VAL_W-1:0] spec_room_gr;
  wire [2*VAL_W-1:0] spec_room_gh;
  wire [2*VAL_W-1:0] spec_room_qr;
  wire [VAL_W-1:0] spec_room_us;
  wire [VAL_W-1:0] spec_room_uh;
  wire [1:0] spec_admit;
  wire [2*REASON_W-1:0] spec_reason;
  wire [2*LEN_W-1:0] spec_gr;
  wire [2*LEN_W-1:0] spec_gs;
  wire [2*LEN_W-1:0] spec_gh;
  wire [2*LEN_W-1:0] spec_qr;
  wire [2*LEN_W-1:0] spec_qs;

  bv_adm_enq_spec #(
      .ROOM_W(ROOM_W)
  ) u_spec (
      .enq_len_s2      (enq_len_s2),
      .enq_live_s2     (enq_live_s2),
      .enq_lossless_s2 (enq_lossless_s2),
      .enq_room_gr_s2  (enq_room_gr_s2),
      .enq_room_gs_s2  (enq_room_gs_s2),
      .enq_room_gh_s2  (enq_room_gh_s2),
      .enq_room_qr_s2  (enq_room_qr_s2),
      .enq_room_qs_s2  (enq_room_qs_s2),
      .pool_room_us_s2 (pool_room_us_s2),
      .pool_room_uh_s2 (pool_room_uh_s2),
      .enq_grp_match_s2(enq_grp_match_s2),
      .enq_que_match_s2(enq_que_match_s2),
      .enq_same_grp_s2 (enq_same_grp_s2),
      .enq_same_que_s2 (enq_same_que_s2),
      .prev_enq_eff    (prev_enq_eff),
      .prev_enq_gr     (prev_enq_gr),
      .prev_enq_gs     (prev_enq_gs),
      .prev_enq_gh     (prev_enq_gh),
      .prev_enq_qr     (prev_enq_qr),
      .prev_enq_qs     (prev_enq_qs),
      .prev_rel_eff    (prev_rel_eff),
      .prev_rel_gr     (prev_rel_gr),
      .prev_rel_gs     (prev_rel_gs),
      .prev_rel_gh     (prev_rel_gh),
      .prev_rel_qr     (prev_rel_qr),
      .prev_rel_qs     (prev_rel_qs),
      .spec_room_gr    (spec_room_gr),
      .spec_room_gh    (spec_room_gh),
      .spec_room_qr    (spec_room_qr),
      .spec_room_us    (spec_room_us),
      .spec_room_uh    (spec_room_uh),
      .spec_admit      (spec_admit),
      .spec_reason     (spec_reason),
      .spec_gr         (spec_gr),
      .spec_gs         (spec_gs),
      .spec_gh         (spec_gh),
      .spec_qr         (spec_qr),
      .spec_qs         (spec_qs)
  );

  wire in_domain;

  bv_adm_enq_window #(
      .ROOM_W(ROOM_W),
      .PART_W(PART_W)
  ) u_window (
      .enq_len_s2     (enq_len_s2),
      .enq_len_pair_s2(enq_len_pair_s2),
      .enq_live_s2    (enq_live_s2),
      .enq_lossless_s2(enq_lossless_s2),
      .enq_room_gr_s2 (enq_room_gr_s2),
      .enq_room_gs_s2 (enq_room_gs_s2),
      .enq_room_gh_s2 (enq_room_gh_s2),
      .enq_room_qr_s2 (enq_room_qr_s2),
      .enq_room_qs_s2 (enq_room_qs_s2),
      .pool_room_us_s2(pool_room_us_s2),
      .pool_room_uh_s2(pool_room_uh_s2),
      .enq_same_grp_s2(enq_same_grp_s2),
      .in_window      (in_domain)
  );

  function automatic [VAL_W-1:0] charge;
    input [LEN_W-1:0] cells;
    input enable;
    begin
      charge = enable ? {{(VAL_W - LEN_W) {1'b0}}, cells} : {VAL_W{1'b0}};
    end
  endfunction

  // a charge fits when it is at most the forwarded room, and zero when that room is not positive
  function automatic fits;
    input [VAL_W-1:0] cells;
    input [VAL_W-1:0] room;
    begin
      fits = $signed(room) < 0 ? cells == 0 : cells <= room;
    end
  endfunction

  function automatic fits_lanes;
    input joint;
    input [VAL_W-1:0] cells0;
    input [VAL_W-1:0] cells1;
    input [2*VAL_W-1:0] room;
    begin
      fits_lanes = joint ? fits(cells0 + cells1, room[0+:VAL_W]) :
          fits(cells0, room[0+:VAL_W]) && fits(cells1, room[VAL_W+:VAL_W]);
    end
  endfunction

  reg [NUM_TERMS-1:0] term_holds;
  reg [VAL_W-1:0] lane_gr[0:1];
  reg [VAL_W-1:0] lane_gs[0:1];
  reg [VAL_W-1:0] lane_gh[0:1];
  reg [VAL_W-1:0] lane_qr[0:1];

  always @(*) begin
    // an admitted request is live and answered ADMIT, and its parts fill both views,
    // summed two bits wider so that three parts cannot wrap
    term_holds[0] = 1'b1;
    for (int lane = 0; lane < 2; lane++) begin
      term_holds[0] = term_holds[0] && (!enq_admit_s2[lane] || (enq_live_s2[lane] &&
          enq_reason_s2[REASON_W*lane+:REASON_W] == RSN_ADMIT &&
          {2'b0, enq_gr_s2[LEN_W*lane+:LEN_W]} + {2'b0, enq_gs_s2[LEN_W*lane+:LEN_W]} +
          {2'b0, enq_gh_s2[LEN_W*lane+:LEN_W]} == {2'b0, enq_len_s2[LEN_W*lane+:LEN_W]} &&
          {1'b0, enq_qr_s2[LEN_W*lane+:LEN_W]} + {1'b0, enq_qs_s2[LEN_W*lane+:LEN_W]} ==
          {1'b0, enq_len_s2[LEN_W*lane+:LEN_W]}));
    end

    // the charges of both lanes fit the rooms forwarded past the previous batch
    for (int lane = 0; lane < 2; lane++) begin
      lane_gr[lane] = charge(enq_gr_s2[LEN_W*lane+:LEN_W], enq_admit_s2[lane]);
      lane_gs[lane] = charge(enq_gs_s2[LEN_W*lane+:LEN_W], enq_admit_s2[lane]);
      lane_gh[lane] = charge(enq_gh_s2[LEN_W*lane+:LEN_W], enq_admit_s2[lane]);
      lane_qr[lane] = charge(enq_qr_s2[LEN_W*lane+:LEN_W], enq_admit_s2[lane]);
    end
    term_holds[1] =
        fits_lanes(enq_admit_s2[0] && enq_same_grp_s2, lane_gr[0], lane_gr[1], spec_room_gr) &&
        fits_lanes(enq_admit_s2[0] && enq_same_grp_s2, lane_gh[0], lane_gh[1], spec_room_gh) &&
        fits_lanes(enq_admit_s2[0] && enq_same_que_s2, lane_qr[0], lane_qr[1], spec_room_qr) &&
        fits(lane_gs[0] + lane_gs[1], spec_room_us) && fits(lane_gh[0] + lane_gh[1], spec_room_uh);

    // verdict and parts of the specification, lane 0 and lane 1
    for (int lane = 0; lane < 2; lane++) begin
      term_holds[2+lane] = enq_admit_s2[lane] == spec_admit[lane] && (!enq_live_s2[lane] || (
          enq_reason_s2[REASON_W*lane+:REASON_W] == spec_reason[REASON_W*lane+:REASON_W] &&
          enq_gr_s2[LEN_W*lane+:LEN_W] == spec_gr[LEN_W*lane+:LEN_W] &&
          enq_gs_s2[LEN_W*lane+:LEN_W] == spec_gs[LEN_W*lane+:LEN_W] &&
          enq_gh_s2[LEN_W*lane+:LEN_W] == spec_gh[LEN_W*lane+:LEN_W] &&
          enq_qr_s2[LEN_W*lane+:LEN_W] == spec_qr[LEN_W*lane+:LEN_W] &&
          enq_qs_s2[LEN_W*lane+:LEN_W] == spec_qs[LEN_W*lane+:LEN_W]));
    end
  end

  wire holds = &term_holds;
  wire checked_holds = (TERM < 0) ? holds : term_holds[TERM];

  generate
    if (ASSUME) begin : g_assume
      always @(*) begin
        assume (!in_domain || holds);
      end
    end else begin : g_assert
      always @(*) begin
        assert (!in_domain || checked_holds);
      end
    end
  endgenerate

endmodule
