module bv_adm_rooms_contract #(
    parameter ROOM_W = 13,
    parameter ASSUME = 0,
    parameter TERM   = -1
) (
    enq_live_s2,
    enq_grp_s2,
    enq_que_s2,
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
    limit_gr,
    limit_gh,
    limit_qr,
    limit_us,
    limit_uh,
    count_gr,
    count_gh,
    count_qr,
    count_us,
    count_uh
);

  localparam LEN_W = 6;
  localparam CNT_W = 6;
  localparam GIDX_W = 2;
  localparam QIDX_W = 2;
  localparam VAL_W = 16;

  // one batch charges at most two full lengths, so a room this large never binds
  localparam signed [VAL_W-1:0] ROOM_UNBOUND = 2 * (2 ** LEN_W - 1) + 4;

  input wire [1:0] enq_live_s2;
  input wire [2*GIDX_W-1:0] enq_grp_s2;
  input wire [2*QIDX_W-1:0] enq_que_s2;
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
  input wire [2*CNT_W-1:0] limit_gr;
  input wire [2*CNT_W-1:0] limit_gh;
  input wire [2*CNT_W-1:0] limit_qr;
  input wire [CNT_W-1:0] limit_us;
  input wire [CNT_W-1:0] limit_uh;
  input wire [2*VAL_W-1:0] count_gr;
  input wire [2*VAL_W-1:0] count_gh;
  input wire [2*VAL_W-1:0] count_qr;
  input wire [VAL_W-1:0] count_us;
  input wire [VAL_W-1:0] count_uh;

  // the rooms the fits term of the enqueue contract compares against
  wire [2*VAL_W-1:0] spec_room_gr;
  wire [2*VAL_W-1:0] spec_room_gh;
  wire [2*VAL_W-1:0] spec_room_qr;
  wire [VAL_W-1:0] spec_room_us;
  wire [VAL_W-1:0] spec_room_uh;

  bv_adm_enq_spec #(
      .ROOM_W(ROOM_W)
  ) u_spec (
      .enq_len_s2      ({2 * LEN_W{1'b0}}),
      .enq_live_s2     (enq_live_s2),
      .enq_lossless_s2 (2'b00),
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
      .spec_admit      (),
      .spec_reason     (),
      .spec_gr         (),
      .spec_gs         (),
      .spec_gh         (),
      .spec_qr         (),
      .spec_qs         ()
  );

  // The room equals the limit less the count. Where the S1 window saturated it, the room
  // stays negative but above the true value, or stays unbound but below it.
  function automatic agrees;
    input [VAL_W-1:0] room;
    input [CNT_W-1:0] limit;
    input [VAL_W-1:0] count;
    reg signed [VAL_W-1:0] exact;
    begin
      exact = $signed({{(VAL_W - CNT_W) {1'b0}}, limit}) - $signed(count);
      agrees = $signed(room) == exact || ($signed(room) < 0 && exact < $signed(room)) ||
          ($signed(room) >= ROOM_UNBOUND && $signed(room) < exact);
    end
  endfunction

  reg rooms_match;
  reg pools_match;
  reg pairs_match;

  always @(*) begin
    pools_match = enq_live_s2 == 2'b00 || (agrees(spec_room_us, limit_us, count_us) &&
        agrees(spec_room_uh, limit_uh, count_uh));
    rooms_match = 1'b1;
    for (int lane = 0; lane < 2; lane++) begin
      rooms_match = rooms_match && (!enq_live_s2[lane] || (agrees(
          spec_room_gr[VAL_W*lane+:VAL_W], limit_gr[CNT_W*lane+:CNT_W], count_gr[VAL_W*lane+:VAL_W]
      ) && agrees(
          spec_room_gh[VAL_W*lane+:VAL_W], limit_gh[CNT_W*lane+:CNT_W], count_gh[VAL_W*lane+:VAL_W]
      ) && agrees(
          spec_room_qr[VAL_W*lane+:VAL_W], limit_qr[CNT_W*lane+:CNT_W], count_qr[VAL_W*lane+:VAL_W]
      )));
    end

    // two live lanes of one group or queue are flagged as such and given one room
    pairs_match = 1'b1;
    if (enq_live_s2 == 2'b11) begin
      pairs_match = enq_same_grp_s2 == (enq_grp_s2[0+:GIDX_W] == enq_grp_s2[GIDX_W+:GIDX_W]) &&
          enq_same_que_s2 == (enq_que_s2[0+:QIDX_W] == enq_que_s2[QIDX_W+:QIDX_W]) &&
          (!enq_same_grp_s2 || (spec_room_gr[0+:VAL_W] == spec_room_gr[VAL_W+:VAL_W] &&
          spec_room_gh[0+:VAL_W] == spec_room_gh[VAL_W+:VAL_W])) &&
          (!enq_same_que_s2 || spec_room_qr[0+:VAL_W] == spec_room_qr[VAL_W+:VAL_W]);
    end
  end

  generate
    if (ASSUME) begin : g_assume
      always @(*) begin
        assume (rooms_match && pools_match && pairs_match);
      end
    end else begin : g_assert
      always @(*) begin
        assert (!(TERM < 0 || TERM == 0) || rooms_match);
        assert (!(TERM < 0 || TERM == 1) || pools_match);
        assert (!(TERM < 0 || TERM == 2) || pairs_match);
      end
    end
  endgenerate

endmodule
