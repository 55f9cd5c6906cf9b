module bv_adm_enq_spec #(
    parameter ROOM_W = 13
) (
    enq_len_s2,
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
    spec_room_gr,
    spec_room_gh,
    spec_room_qr,
    spec_room_us,
    spec_room_uh,
    spec_admit,
    spec_reason,
    spec_gr,
    spec_gs,
    spec_gh,
    spec_qr,
    spec_qs
);

  localparam LEN_W = 6;
  localparam REASON_W = 3;
  localparam VAL_W = 16;

  localparam [REASON_W-1:0] RSN_ADMIT = 3'd0;
  localparam [REASON_W-1:0] RSN_DROP_THRESH = 3'd1;
  localparam [REASON_W-1:0] RSN_DROP_POOL = 3'd2;
  localparam [REASON_W-1:0] RSN_DROP_HDRM = 3'd3;

  input wire [2*LEN_W-1:0] enq_len_s2;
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
  output wire [2*VAL_W-1:0] spec_room_gr;
  output wire [2*VAL_W-1:0] spec_room_gh;
  output wire [2*VAL_W-1:0] spec_room_qr;
  output wire [VAL_W-1:0] spec_room_us;
  output wire [VAL_W-1:0] spec_room_uh;
  output wire [1:0] spec_admit;
  output wire [2*REASON_W-1:0] spec_reason;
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

  // room plus the returns and less the charges of the previous batch that hit it
  function automatic signed [VAL_W-1:0] forward;
    input [ROOM_W-1:0] room;
    input [3:0] hit;
    input [2*LEN_W-1:0] charge;
    input [2*LEN_W-1:0] ret;
    begin
      forward = {{(VAL_W - ROOM_W) {room[ROOM_W-1]}}, room} + part(ret[0+:LEN_W], hit[2]) +
          part(ret[LEN_W+:LEN_W], hit[3]) - part(charge[0+:LEN_W], hit[0]) -
          part(charge[LEN_W+:LEN_W], hit[1]);
    end
  endfunction

  function automatic signed [VAL_W-1:0] floor_zero;
    input signed [VAL_W-1:0] room;
    begin
      floor_zero = (room < 0) ? {VAL_W{1'b0}} : room;
    end
  endfunction

  function automatic signed [VAL_W-1:0] smaller;
    input signed [VAL_W-1:0] first;
    input signed [VAL_W-1:0] second;
    begin
      smaller = (first < second) ? first : second;
    end
  endfunction

  wire [3:0] prev_eff = {prev_rel_eff, prev_enq_eff};

  reg signed [VAL_W-1:0] room_gr[0:1];
  reg signed [VAL_W-1:0] room_gs[0:1];
  reg signed [VAL_W-1:0] room_gh[0:1];
  reg signed [VAL_W-1:0] room_qr[0:1];
  reg signed [VAL_W-1:0] room_qs[0:1];
  reg signed [VAL_W-1:0] room_us;
  reg signed [VAL_W-1:0] room_uh;
  reg signed [VAL_W-1:0] start_gr[0:1];
  reg signed [VAL_W-1:0] start_gh[0:1];
  reg signed [VAL_W-1:0] start_qr[0:1];
  reg signed [VAL_W-1:0] start_us;
  reg signed [VAL_W-1:0] start_uh;
  reg signed [VAL_W-1:0] cells;
  reg signed [VAL_W-1:0] rest;
  reg signed [VAL_W-1:0] take_gr[0:1];
  reg signed [VAL_W-1:0] take_gs[0:1];
  reg signed [VAL_W-1:0] take_gh[0:1];
  reg signed [VAL_W-1:0] take_qr[0:1];
  reg signed [VAL_W-1:0] take_qs[0:1];
  reg thresh_ok;
  reg pool_ok;
  reg hdrm_ok;
  reg [REASON_W-1:0] reason[0:1];
  reg [1:0] admit;

  // the enqueue rule of the interface specification, lane 1 after an admitted lane 0
  always @(*) begin
    room_us = forward(pool_room_us_s2, prev_eff, prev_enq_gs, prev_rel_gs);
    room_uh = forward(pool_room_uh_s2, prev_eff, prev_enq_gh, prev_rel_gh);
    for (int lane = 0; lane < 2; lane++) begin
      room_gr[lane] = forward(
        enq_room_gr_s2[ROOM_W*lane+:ROOM_W],
        enq_grp_match_s2[4*lane+:4] & prev_eff,
        prev_enq_gr,
        prev_rel_gr
      );
      room_gs[lane] = forward(
        enq_room_gs_s2[ROOM_W*lane+:ROOM_W],
        enq_grp_match_s2[4*lane+:4] & prev_eff,
        prev_enq_gs,
        prev_rel_gs
      );
      room_gh[lane] = forward(
        enq_room_gh_s2[ROOM_W*lane+:ROOM_W],
        enq_grp_match_s2[4*lane+:4] & prev_eff,
        prev_enq_gh,
        prev_rel_gh
      );
      room_qr[lane] = forward(
        enq_room_qr_s2[ROOM_W*lane+:ROOM_W],
        enq_que_match_s2[4*lane+:4] & prev_eff,
        prev_enq_qr,
        prev_rel_qr
      );
      room_qs[lane] = forward(
        enq_room_qs_s2[ROOM_W*lane+:ROOM_W],
        enq_que_match_s2[4*lane+:4] & prev_eff,
        prev_enq_qs,
        prev_rel_qs
      );
      start_gr[lane] = room_gr[lane];
      start_gh[lane] = room_gh[lane];
      start_qr[lane] = room_qr[lane];
    end
    start_us = room_us;
    start_uh = room_uh;

    for (int lane = 0; lane < 2; lane++) begin
      if (lane == 1 && admit[0]) begin
        room_us = room_us - take_gs[0];
        room_uh = room_uh - take_gh[0];
        if (enq_same_grp_s2) begin
          room_gr[1] = room_gr[0] - take_gr[0];
          room_gs[1] = room_gs[0] - take_gs[0];
          room_gh[1] = room_gh[0] - take_gh[0];
        end
        if (enq_same_que_s2) begin
          room_qr[1] = room_qr[0] - take_qr[0];
          room_qs[1] = room_qs[0] - take_qs[0];
        end
      end

      cells = part(enq_len_s2[LEN_W*lane+:LEN_W], 1'b1);
      take_gr[lane] = smaller(cells, floor_zero(room_gr[lane]));
      rest = cells - take_gr[lane];
      take_qr[lane] = smaller(cells, floor_zero(room_qr[lane]));
      take_qs[lane] = cells - take_qr[lane];

      thresh_ok = take_qs[lane] == 0 || take_qs[lane] <= room_qs[lane];
      pool_ok = rest <= floor_zero(room_us);
      take_gs[lane] = enq_lossless_s2[lane] ?
          smaller(rest, smaller(floor_zero(room_gs[lane]), floor_zero(room_us))) : rest;
      take_gh[lane] = rest - take_gs[lane];
      hdrm_ok = take_gh[lane] == 0 || (take_gh[lane] <= room_gh[lane] && take_gh[lane] <= room_uh);

      if (enq_lossless_s2[lane]) begin
        reason[lane] = hdrm_ok ? RSN_ADMIT : RSN_DROP_HDRM;
      end else if (!thresh_ok) begin
        reason[lane] = RSN_DROP_THRESH;
      end else if (!pool_ok) begin
        reason[lane] = RSN_DROP_POOL;
      end else begin
        reason[lane] = RSN_ADMIT;
      end
      admit[lane] = enq_live_s2[lane] && reason[lane] == RSN_ADMIT;
    end
  end

  assign spec_room_gr = {start_gr[1], start_gr[0]};
  assign spec_room_gh = {start_gh[1], start_gh[0]};
  assign spec_room_qr = {start_qr[1], start_qr[0]};
  assign spec_room_us = start_us;
  assign spec_room_uh = start_uh;
  assign spec_admit = admit;
  assign spec_reason = {reason[1], reason[0]};
  assign spec_gr = {take_gr[1][LEN_W-1:0], take_gr[0][LEN_W-1:0]};
  assign spec_gs = {take_gs[1][LEN_W-1:0], take_gs[0][LEN_W-1:0]};
  assign spec_gh = {take_gh[1][LEN_W-1:0], take_gh[0][LEN_W-1:0]};
  assign spec_qr = {take_qr[1][LEN_W-1:0], take_qr[0][LEN_W-1:0]};
  assign spec_qs = {take_qs[1][LEN_W-1:0], take_qs[0][LEN_W-1:0]};

endmodule
