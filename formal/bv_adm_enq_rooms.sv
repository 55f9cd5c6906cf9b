module bv_adm_enq_rooms #(
    parameter ROOM_W = 13,
    parameter ASSUME = 0
) (
    len0,
    us_sum,
    us_carry,
    uh_sum,
    uh_carry,
    gr0_sum,
    gr0_carry,
    gs0_sum,
    gs0_carry,
    gr_rem_sum,
    gr_rem_carry,
    us_len_sum,
    us_len_carry,
    us_part_sum,
    us_part_carry,
    us_thresh_sum,
    us_thresh_carry,
    uh_len_sum,
    uh_len_carry,
    uh_part_sum,
    uh_part_carry,
    uh_thresh_len_sum,
    uh_thresh_len_carry,
    uh_thresh_part_sum,
    uh_thresh_part_carry,
    uh_pool_len_sum,
    uh_pool_len_carry,
    uh_pool_part_sum,
    uh_pool_part_carry,
    pools_none_sum,
    pools_none_carry,
    pools_len_sum,
    pools_len_carry,
    pools_part_sum,
    pools_part_carry
);

  localparam LEN_W = 6;

  input wire [LEN_W-1:0] len0;
  input wire [ROOM_W-1:0] us_sum;
  input wire [ROOM_W-1:0] us_carry;
  input wire [ROOM_W-1:0] uh_sum;
  input wire [ROOM_W-1:0] uh_carry;
  input wire [ROOM_W-1:0] gr0_sum;
  input wire [ROOM_W-1:0] gr0_carry;
  input wire [ROOM_W-1:0] gs0_sum;
  input wire [ROOM_W-1:0] gs0_carry;
  input wire [ROOM_W-1:0] gr_rem_sum;
  input wire [ROOM_W-1:0] gr_rem_carry;
  input wire [ROOM_W-1:0] us_len_sum;
  input wire [ROOM_W-1:0] us_len_carry;
  input wire [ROOM_W-1:0] us_part_sum;
  input wire [ROOM_W-1:0] us_part_carry;
  input wire [ROOM_W-1:0] us_thresh_sum;
  input wire [ROOM_W-1:0] us_thresh_carry;
  input wire [ROOM_W-1:0] uh_len_sum;
  input wire [ROOM_W-1:0] uh_len_carry;
  input wire [ROOM_W-1:0] uh_part_sum;
  input wire [ROOM_W-1:0] uh_part_carry;
  input wire [ROOM_W-1:0] uh_thresh_len_sum;
  input wire [ROOM_W-1:0] uh_thresh_len_carry;
  input wire [ROOM_W-1:0] uh_thresh_part_sum;
  input wire [ROOM_W-1:0] uh_thresh_part_carry;
  input wire [ROOM_W-1:0] uh_pool_len_sum;
  input wire [ROOM_W-1:0] uh_pool_len_carry;
  input wire [ROOM_W-1:0] uh_pool_part_sum;
  input wire [ROOM_W-1:0] uh_pool_part_carry;
  input wire [ROOM_W-1:0] pools_none_sum;
  input wire [ROOM_W-1:0] pools_none_carry;
  input wire [ROOM_W-1:0] pools_len_sum;
  input wire [ROOM_W-1:0] pools_len_carry;
  input wire [ROOM_W-1:0] pools_part_sum;
  input wire [ROOM_W-1:0] pools_part_carry;

  wire [ROOM_W-1:0] cells = {{(ROOM_W - LEN_W) {1'b0}}, len0};
  wire [ROOM_W-1:0] us = us_sum + us_carry;
  wire [ROOM_W-1:0] uh = uh_sum + uh_carry;
  wire [ROOM_W-1:0] gr0 = gr0_sum + gr0_carry;
  wire [ROOM_W-1:0] gs0 = gs0_sum + gs0_carry;
  wire [ROOM_W-1:0] gr_rem = gr_rem_sum + gr_rem_carry;
  wire [ROOM_W-1:0] us_len = us_len_sum + us_len_carry;
  wire [ROOM_W-1:0] us_part = us_part_sum + us_part_carry;
  wire [ROOM_W-1:0] uh_len = uh_len_sum + uh_len_carry;
  wire [ROOM_W-1:0] uh_part = uh_part_sum + uh_part_carry;

  // each carry-save step of the lane 1 pool rooms, modulo 2^ROOM_W
  wire holds = gr_rem == gr0 - cells && us_len == us - cells && us_part == us + gr_rem &&
      us_thresh_sum + us_thresh_carry == us - gs0 && uh_len == uh - cells &&
      uh_part == uh + gr_rem && uh_thresh_len_sum + uh_thresh_len_carry == uh_len + gs0 &&
      uh_thresh_part_sum + uh_thresh_part_carry == uh_part + gs0 &&
      uh_pool_len_sum + uh_pool_len_carry == uh_len + us &&
      uh_pool_part_sum + uh_pool_part_carry == uh_part + us &&
      pools_none_sum + pools_none_carry == us + uh &&
      pools_len_sum + pools_len_carry == us_len + uh &&
      pools_part_sum + pools_part_carry == us_part + uh;

  generate
    if (ASSUME) begin : g_assume
      always @(*) begin
        assume (holds);
      end
    end else begin : g_assert
      always @(*) begin
        assert (holds);
      end
    end
  endgenerate

endmodule
