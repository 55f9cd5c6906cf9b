module bv_adm_grp_contract #(
    parameter ROOM_W = 13,
    parameter PART_W = 7,
    parameter ASSUME = 0,
    parameter TERM   = -1
) (
    len,
    lossless,
    room_gr_sum,
    room_gr_carry,
    room_gs_sum,
    room_gs_carry,
    room_gh_sum,
    room_gh_carry,
    room_us_sum,
    room_us_carry,
    room_uh_sum,
    room_uh_carry,
    room_pools_sum,
    room_pools_carry,
    fit_res,
    full_res,
    pool_ok,
    hdrm_ok,
    shared_all,
    shared_none,
    shared_thresh,
    shared_pool,
    part_gr,
    part_gs,
    part_gh
);

  localparam VAL_W = 16;
  localparam NUM_TERMS = 7;

  // rooms a caller can present, sums of two rooms included
  localparam signed [VAL_W-1:0] ROOM_MIN = -1024;
  localparam signed [VAL_W-1:0] ROOM_MAX = 1023;

  input wire [PART_W-1:0] len;
  input wire lossless;
  input wire [ROOM_W-1:0] room_gr_sum;
  input wire [ROOM_W-1:0] room_gr_carry;
  input wire [ROOM_W-1:0] room_gs_sum;
  input wire [ROOM_W-1:0] room_gs_carry;
  input wire [ROOM_W-1:0] room_gh_sum;
  input wire [ROOM_W-1:0] room_gh_carry;
  input wire [ROOM_W-1:0] room_us_sum;
  input wire [ROOM_W-1:0] room_us_carry;
  input wire [ROOM_W-1:0] room_uh_sum;
  input wire [ROOM_W-1:0] room_uh_carry;
  input wire [ROOM_W-1:0] room_pools_sum;
  input wire [ROOM_W-1:0] room_pools_carry;
  input wire fit_res;
  input wire full_res;
  input wire pool_ok;
  input wire hdrm_ok;
  input wire shared_all;
  input wire shared_none;
  input wire shared_thresh;
  input wire shared_pool;
  input wire [PART_W-1:0] part_gr;
  input wire [PART_W-1:0] part_gs;
  input wire [PART_W-1:0] part_gh;

  function automatic signed [VAL_W-1:0] value;
    input [ROOM_W-1:0] sum;
    input [ROOM_W-1:0] carry;
    reg [ROOM_W-1:0] total;
    begin
      total = sum + carry;
      value = {{(VAL_W - ROOM_W) {total[ROOM_W-1]}}, total};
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

  function automatic in_window;
    input signed [VAL_W-1:0] room;
    begin
      in_window = room >= ROOM_MIN && room <= ROOM_MAX;
    end
  endfunction

  wire signed [VAL_W-1:0] gr_room = value(room_gr_sum, room_gr_carry);
  wire signed [VAL_W-1:0] gs_room = value(room_gs_sum, room_gs_carry);
  wire signed [VAL_W-1:0] gh_room = value(room_gh_sum, room_gh_carry);
  wire signed [VAL_W-1:0] us_room = value(room_us_sum, room_us_carry);
  wire signed [VAL_W-1:0] uh_room = value(room_uh_sum, room_uh_carry);
  wire signed [VAL_W-1:0] pools_room = value(room_pools_sum, room_pools_carry);
  wire signed [VAL_W-1:0] cells = {{(VAL_W - PART_W) {1'b0}}, len};

  wire in_domain = len != 0 && in_window(
      gr_room
  ) && in_window(
      gs_room
  ) && in_window(
      gh_room
  ) && in_window(
      us_room
  ) && in_window(
      uh_room
  ) && pools_room == us_room + uh_room;

  // reserve first, then shared up to both rooms, then headroom
  wire signed [VAL_W-1:0] spec_gr = smaller(cells, floor_zero(gr_room));
  wire signed [VAL_W-1:0] spec_rem = cells - spec_gr;
  wire spec_all = spec_rem == 0 || (spec_rem <= gs_room && spec_rem <= us_room);
  wire spec_none = !spec_all && (gs_room <= 0 || us_room <= 0);
  wire spec_thresh = !spec_all && !spec_none && gs_room <= us_room;
  wire signed [VAL_W-1:0] spec_gs = lossless ? smaller(
      spec_rem, smaller(floor_zero(gs_room), floor_zero(us_room))
  ) : spec_rem;
  wire signed [VAL_W-1:0] spec_gh = spec_rem - spec_gs;
  wire spec_pool_ok = spec_rem == 0 || spec_rem <= us_room;
  wire spec_hdrm_ok = spec_gh == 0 || (spec_gh <= gh_room && spec_gh <= uh_room);

  // one term per output, so a proof can take them one at a time
  wire [NUM_TERMS-1:0] term_holds;

  assign term_holds[0] = fit_res == (cells <= gr_room) && full_res == (gr_room <= 0);
  assign term_holds[1] = pool_ok == spec_pool_ok;
  assign term_holds[2] = !lossless || hdrm_ok == spec_hdrm_ok;
  assign term_holds[3] = shared_all == spec_all && shared_none == spec_none;
  assign term_holds[4] = shared_thresh == spec_thresh &&
      shared_pool == (!spec_all && !spec_none && !spec_thresh);
  assign term_holds[5] = part_gr == spec_gr[PART_W-1:0];
  assign term_holds[6] = part_gs == spec_gs[PART_W-1:0] && part_gh == spec_gh[PART_W-1:0];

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
