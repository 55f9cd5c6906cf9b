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
    case_us_sum,
    case_us_carry,
    case_uh_sum,
    case_uh_carry,
    case_pools_sum,
    case_pools_carry
);

  localparam LEN_W = 6;
  localparam NUM_CASES = 9;

  input wire [LEN_W-1:0] len0;
  input wire [ROOM_W-1:0] us_sum;
  input wire [ROOM_W-1:0] us_carry;
  input wire [ROOM_W-1:0] uh_sum;
  input wire [ROOM_W-1:0] uh_carry;
  input wire [ROOM_W-1:0] gr0_sum;
  input wire [ROOM_W-1:0] gr0_carry;
  input wire [ROOM_W-1:0] gs0_sum;
  input wire [ROOM_W-1:0] gs0_carry;
  input wire [NUM_CASES*ROOM_W-1:0] case_us_sum;
  input wire [NUM_CASES*ROOM_W-1:0] case_us_carry;
  input wire [NUM_CASES*ROOM_W-1:0] case_uh_sum;
  input wire [NUM_CASES*ROOM_W-1:0] case_uh_carry;
  input wire [NUM_CASES*ROOM_W-1:0] case_pools_sum;
  input wire [NUM_CASES*ROOM_W-1:0] case_pools_carry;

  wire [ROOM_W-1:0] us = us_sum + us_carry;
  wire [ROOM_W-1:0] uh = uh_sum + uh_carry;
  wire [ROOM_W-1:0] gr0 = gr0_sum + gr0_carry;
  wire [ROOM_W-1:0] gs0 = gs0_sum + gs0_carry;
  wire [ROOM_W-1:0] cells = {{(ROOM_W - LEN_W) {1'b0}}, len0};

  // what lane 0 leaves in the pools in each of its cases, modulo 2^ROOM_W
  wire [ROOM_W-1:0] left_len = cells;
  wire [ROOM_W-1:0] left_part = cells - gr0;

  wire [NUM_CASES*ROOM_W-1:0] expect_us = {
    us, us, {ROOM_W{1'b0}}, {ROOM_W{1'b0}}, us - gs0, us - gs0, us - left_part, us - left_len, us
  };
  wire [NUM_CASES*ROOM_W-1:0] expect_uh = {
    uh - left_part,
    uh - left_len,
    uh - left_part + us,
    uh - left_len + us,
    uh - left_part + gs0,
    uh - left_len + gs0,
    uh,
    uh,
    uh
  };

  reg holds;

  always @(*) begin
    holds = 1'b1;
    for (int kase = 0; kase < NUM_CASES; kase++) begin
      holds = holds && case_us_sum[ROOM_W*kase+:ROOM_W] + case_us_carry[ROOM_W*kase+:ROOM_W] ==
          expect_us[ROOM_W*kase+:ROOM_W] &&
          case_uh_sum[ROOM_W*kase+:ROOM_W] + case_uh_carry[ROOM_W*kase+:ROOM_W] ==
          expect_uh[ROOM_W*kase+:ROOM_W] &&
          case_pools_sum[ROOM_W*kase+:ROOM_W] + case_pools_carry[ROOM_W*kase+:ROOM_W] ==
          us + uh - ((kase == 0) ? {ROOM_W{1'b0}} : (kase % 2 == 1) ? left_len : left_part);
    end
  end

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
