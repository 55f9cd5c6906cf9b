module bv_adm_grp #(
    parameter NUM_PORTS = 4,
    parameter NUM_PRIOS = 8,
    parameter NUM_CELLS = 16384,
    parameter ROOM_W = 13,
    parameter PART_W = 7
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

  `include "bv_defs.vh"
  `include "bv_widths.vh"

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
  output wire fit_res;
  output wire full_res;
  output wire pool_ok;
  output wire hdrm_ok;
  output wire shared_all;
  output wire shared_none;
  output wire shared_thresh;
  output wire shared_pool;
  output wire [PART_W-1:0] part_gr;
  output wire [PART_W-1:0] part_gs;
  output wire [PART_W-1:0] part_gh;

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

  function [2*ROOM_W-1:0] add_pairs;
    input [ROOM_W-1:0] a_sum;
    input [ROOM_W-1:0] a_carry;
    input [ROOM_W-1:0] b_sum;
    input [ROOM_W-1:0] b_carry;
    reg [ROOM_W-1:0] mid_sum;
    reg [ROOM_W-1:0] mid_carry;
    begin
      {mid_carry, mid_sum} = csa(a_sum, a_carry, b_sum, 1'b0);
      add_pairs = csa(mid_sum, mid_carry, b_carry, 1'b0);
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

  // p <= 0, as p - 1 < 0
  function nonpos;
    input [ROOM_W-1:0] p_sum;
    input [ROOM_W-1:0] p_carry;
    reg [ROOM_W-1:0] red_sum;
    reg [ROOM_W-1:0] red_carry;
    reg [ROOM_W-1:0] total;
    begin
      {red_carry, red_sum} = csa(p_sum, p_carry, ALL_ONES, 1'b0);
      total = red_sum + red_carry;
      nonpos = total[ROOM_W-1];
    end
  endfunction

  // p <= q, as p + ~q_sum + ~q_carry + 1 < 0
  function pair_le;
    input [ROOM_W-1:0] p_sum;
    input [ROOM_W-1:0] p_carry;
    input [ROOM_W-1:0] q_sum;
    input [ROOM_W-1:0] q_carry;
    reg [ROOM_W-1:0] mid_sum;
    reg [ROOM_W-1:0] mid_carry;
    reg [ROOM_W-1:0] red_sum;
    reg [ROOM_W-1:0] red_carry;
    reg [ROOM_W-1:0] total;
    begin
      {mid_carry, mid_sum} = csa(p_sum, p_carry, ~q_sum, 1'b1);
      {red_carry, red_sum} = csa(mid_sum, mid_carry, ~q_carry, 1'b0);
      total = red_sum + red_carry;
      pair_le = total[ROOM_W-1];
    end
  endfunction

  wire [ROOM_W-1:0] len_ext = {{(ROOM_W - PART_W) {1'b0}}, len};

  // sums of rooms shared by several compares
  wire [ROOM_W-1:0] gr_us_sum;
  wire [ROOM_W-1:0] gr_us_carry;
  wire [ROOM_W-1:0] gr_gs_sum;
  wire [ROOM_W-1:0] gr_gs_carry;
  wire [ROOM_W-1:0] gr_gh_sum;
  wire [ROOM_W-1:0] gr_gh_carry;
  wire [ROOM_W-1:0] gr_uh_sum;
  wire [ROOM_W-1:0] gr_uh_carry;
  wire [ROOM_W-1:0] gs_gh_sum;
  wire [ROOM_W-1:0] gs_gh_carry;
  wire [ROOM_W-1:0] gs_uh_sum;
  wire [ROOM_W-1:0] gs_uh_carry;
  wire [ROOM_W-1:0] us_gh_sum;
  wire [ROOM_W-1:0] us_gh_carry;
  wire [ROOM_W-1:0] gr_gs_gh_sum;
  wire [ROOM_W-1:0] gr_gs_gh_carry;
  wire [ROOM_W-1:0] gr_gs_uh_sum;
  wire [ROOM_W-1:0] gr_gs_uh_carry;
  wire [ROOM_W-1:0] gr_us_gh_sum;
  wire [ROOM_W-1:0] gr_us_gh_carry;
  wire [ROOM_W-1:0] gr_pools_sum;
  wire [ROOM_W-1:0] gr_pools_carry;

  assign {gr_us_carry, gr_us_sum} = add_pairs(
      room_gr_sum, room_gr_carry, room_us_sum, room_us_carry
  );
  assign {gr_gs_carry, gr_gs_sum} = add_pairs(
      room_gr_sum, room_gr_carry, room_gs_sum, room_gs_carry
  );
  assign {gr_gh_carry, gr_gh_sum} = add_pairs(
      room_gr_sum, room_gr_carry, room_gh_sum, room_gh_carry
  );
  assign {gr_uh_carry, gr_uh_sum} = add_pairs(
      room_gr_sum, room_gr_carry, room_uh_sum, room_uh_carry
  );
  assign {gs_gh_carry, gs_gh_sum} = add_pairs(
      room_gs_sum, room_gs_carry, room_gh_sum, room_gh_carry
  );
  assign {gs_uh_carry, gs_uh_sum} = add_pairs(
      room_gs_sum, room_gs_carry, room_uh_sum, room_uh_carry
  );
  assign {us_gh_carry, us_gh_sum} = add_pairs(
      room_us_sum, room_us_carry, room_gh_sum, room_gh_carry
  );
  assign {gr_gs_gh_carry, gr_gs_gh_sum} = add_pairs(
      gr_gs_sum, gr_gs_carry, room_gh_sum, room_gh_carry
  );
  assign {gr_gs_uh_carry, gr_gs_uh_sum} = add_pairs(
      gr_gs_sum, gr_gs_carry, room_uh_sum, room_uh_carry
  );
  assign {gr_us_gh_carry, gr_us_gh_sum} = add_pairs(
      gr_us_sum, gr_us_carry, room_gh_sum, room_gh_carry
  );
  assign {gr_pools_carry, gr_pools_sum} = add_pairs(
      room_gr_sum, room_gr_carry, room_pools_sum, room_pools_carry
  );

  // reserve
  assign fit_res = len_le(len_ext, room_gr_sum, room_gr_carry);
  assign full_res = nonpos(room_gr_sum, room_gr_carry);

  wire rem_len = !fit_res && full_res;

  // shared, remainder r = len (full reserve) or len - room_gr
  wire len_le_us = len_le(len_ext, room_us_sum, room_us_carry);
  wire part_le_us = len_le(len_ext, gr_us_sum, gr_us_carry);
  wire len_le_gs = len_le(len_ext, room_gs_sum, room_gs_carry);
  wire part_le_gs = len_le(len_ext, gr_gs_sum, gr_gs_carry);
  wire gs_low = nonpos(room_gs_sum, room_gs_carry);
  wire us_low = nonpos(room_us_sum, room_us_carry);
  wire gs_le_us = pair_le(room_gs_sum, room_gs_carry, room_us_sum, room_us_carry);

  wire rem_le_us = rem_len ? len_le_us : part_le_us;
  wire rem_le_gs = rem_len ? len_le_gs : part_le_gs;

  assign pool_ok = fit_res || rem_le_us;

  // lossless shared part s = min(r, room_gs, room_us) clamped at zero
  assign shared_all = fit_res || (rem_le_gs && rem_le_us);
  assign shared_none = !shared_all && (gs_low || us_low);
  assign shared_thresh = !shared_all && !shared_none && gs_le_us;
  assign shared_pool = !shared_all && !shared_none && !gs_le_us;

  // headroom part h = r, r - room_gs or r - room_us, against room_gh and room_uh
  wire none_len_gh = len_le(len_ext, room_gh_sum, room_gh_carry);
  wire none_len_uh = len_le(len_ext, room_uh_sum, room_uh_carry);
  wire none_part_gh = len_le(len_ext, gr_gh_sum, gr_gh_carry);
  wire none_part_uh = len_le(len_ext, gr_uh_sum, gr_uh_carry);
  wire thresh_len_gh = len_le(len_ext, gs_gh_sum, gs_gh_carry);
  wire thresh_len_uh = len_le(len_ext, gs_uh_sum, gs_uh_carry);
  wire thresh_part_gh = len_le(len_ext, gr_gs_gh_sum, gr_gs_gh_carry);
  wire thresh_part_uh = len_le(len_ext, gr_gs_uh_sum, gr_gs_uh_carry);
  wire pool_len_gh = len_le(len_ext, us_gh_sum, us_gh_carry);
  wire pool_len_uh = len_le(len_ext, room_pools_sum, room_pools_carry);
  wire pool_part_gh = len_le(len_ext, gr_us_gh_sum, gr_us_gh_carry);
  wire pool_part_uh = len_le(len_ext, gr_pools_sum, gr_pools_carry);

  wire none_ok = rem_len ? (none_len_gh && none_len_uh) : (none_part_gh && none_part_uh);
  wire thresh_ok = rem_len ? (thresh_len_gh && thresh_len_uh) : (thresh_part_gh && thresh_part_uh);
  wire pool_fit = rem_len ? (pool_len_gh && pool_len_uh) : (pool_part_gh && pool_part_uh);

  assign hdrm_ok = shared_all || (shared_none && none_ok) || (shared_thresh && thresh_ok) ||
      (shared_pool && pool_fit);

  // split values, exact whenever selected because they lie in 0 to 2 * 63
  wire [PART_W-1:0] room_gr_value = room_gr_sum[PART_W-1:0] + room_gr_carry[PART_W-1:0];
  wire [PART_W-1:0] room_gs_value = room_gs_sum[PART_W-1:0] + room_gs_carry[PART_W-1:0];
  wire [PART_W-1:0] room_us_value = room_us_sum[PART_W-1:0] + room_us_carry[PART_W-1:0];
  wire [PART_W-1:0] part_rem = len - room_gr_value;

  reg  [PART_W-1:0] rem;
  reg  [PART_W-1:0] shared;

  always @(*) begin
    if (fit_res) begin
      rem = {PART_W{1'b0}};
    end else if (full_res) begin
      rem = len;
    end else begin
      rem = part_rem;
    end
  end

  always @(*) begin
    if (!lossless || shared_all) begin
      shared = rem;
    end else if (shared_none) begin
      shared = {PART_W{1'b0}};
    end else if (shared_thresh) begin
      shared = room_gs_value;
    end else begin
      shared = room_us_value;
    end
  end

  assign part_gr = len - rem;
  assign part_gs = shared;
  assign part_gh = rem - shared;

endmodule
