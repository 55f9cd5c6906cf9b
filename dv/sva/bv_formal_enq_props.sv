module bv_formal_enq_props #(
    parameter NUM_PORTS = 4,
    parameter NUM_PRIOS = 8,
    parameter NUM_CELLS = 16384
) (
    clk,
    rst_n,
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
    enq_same_grp_s2
);

  // shared include, most of its constants belong to other units
  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_widths.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ROOM_W = 13;
  localparam PART_W = LEN_W + 1;

  input wire clk;
  input wire rst_n;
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
  input wire enq_same_grp_s2;

  function automatic saturated(input [ROOM_W-1:0] room);
    begin
      saturated = $signed(room) >= -128 && $signed(room) <= 256;
    end
  endfunction

  // operand window of the enqueue decision
  reg in_window;

  always @(*) begin
    in_window = enq_live_s2 == 2'b00 || (saturated(pool_room_us_s2) && saturated(pool_room_uh_s2));
    in_window &= enq_live_s2 != 2'b11 || (enq_len_pair_s2 ==
        {1'b0, enq_len_s2[0+:LEN_W]} + {1'b0, enq_len_s2[LEN_W+:LEN_W]} &&
        (!enq_same_grp_s2 || enq_lossless_s2[0] == enq_lossless_s2[1]));
    for (int lane = 0; lane < 2; lane++) begin
      in_window &= !enq_live_s2[lane] || (enq_len_s2[LEN_W*lane+:LEN_W] != 0 &&
          saturated(enq_room_gr_s2[ROOM_W*lane+:ROOM_W]) &&
          saturated(enq_room_gs_s2[ROOM_W*lane+:ROOM_W]) &&
          saturated(enq_room_gh_s2[ROOM_W*lane+:ROOM_W]) &&
          saturated(enq_room_qr_s2[ROOM_W*lane+:ROOM_W]) &&
          saturated(enq_room_qs_s2[ROOM_W*lane+:ROOM_W]));
    end
  end

  // flops start random in simulation, so nothing is checked before a reset
  reg reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  a_formal_enq_window :
  assert property (@(posedge clk) disable iff (!(rst_n && reset_seen)) in_window);

endmodule

bind bv_commit bv_formal_enq_props #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_PRIOS(NUM_PRIOS),
    .NUM_CELLS(NUM_CELLS)
) u_formal_enq_props (
    .clk            (clk),
    .rst_n          (rst_n),
    .enq_len_s2     (u_adm.enq_len_s2),
    .enq_len_pair_s2(u_adm.enq_len_pair_s2),
    .enq_live_s2    (u_adm.enq_live_s2),
    .enq_lossless_s2(u_adm.enq_lossless_s2),
    .enq_room_gr_s2 (u_adm.enq_room_gr_s2),
    .enq_room_gs_s2 (u_adm.enq_room_gs_s2),
    .enq_room_gh_s2 (u_adm.enq_room_gh_s2),
    .enq_room_qr_s2 (u_adm.enq_room_qr_s2),
    .enq_room_qs_s2 (u_adm.enq_room_qs_s2),
    .pool_room_us_s2(u_adm.pool_room_us_s2),
    .pool_room_uh_s2(u_adm.pool_room_uh_s2),
    .enq_same_grp_s2(u_adm.enq_same_grp_s2)
);
