module bv_adm_fwd #(
    parameter NUM_PORTS = 4,
    parameter NUM_PRIOS = 8,
    parameter NUM_CELLS = 16384,
    parameter ROOM_W = 13
) (
    base,
    add0,
    add1,
    sub0,
    sub1,
    sum,
    carry
);

  `include "bv_defs.vh"
  `include "bv_widths.vh"

  input wire [ROOM_W-1:0] base;
  input wire [LEN_W-1:0] add0;
  input wire [LEN_W-1:0] add1;
  input wire [LEN_W-1:0] sub0;
  input wire [LEN_W-1:0] sub1;
  output wire [ROOM_W-1:0] sum;
  output wire [ROOM_W-1:0] carry;

  localparam PAD_W = ROOM_W - LEN_W;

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

  wire [ROOM_W-1:0] add0_ext = {{PAD_W{1'b0}}, add0};
  wire [ROOM_W-1:0] add1_ext = {{PAD_W{1'b0}}, add1};
  wire [ROOM_W-1:0] sub0_inv = ~{{PAD_W{1'b0}}, sub0};
  wire [ROOM_W-1:0] sub1_inv = ~{{PAD_W{1'b0}}, sub1};

  // the two injected ones complete the negation of both subtrahends
  wire [ROOM_W-1:0] level1_sum;
  wire [ROOM_W-1:0] level1_carry;
  wire [ROOM_W-1:0] level2_sum;
  wire [ROOM_W-1:0] level2_carry;

  assign {level1_carry, level1_sum} = csa(base, add0_ext, add1_ext, 1'b0);
  assign {level2_carry, level2_sum} = csa(level1_sum, sub0_inv, sub1_inv, 1'b1);
  assign {carry, sum} = csa(level2_sum, level1_carry, level2_carry, 1'b1);

endmodule
