module bv_adm_fwd_contract #(
    parameter ROOM_W = 13,
    parameter ASSUME = 0
) (
    base,
    add0,
    add1,
    sub0,
    sub1,
    sum,
    carry
);

  localparam LEN_W = 6;

  input wire [ROOM_W-1:0] base;
  input wire [LEN_W-1:0] add0;
  input wire [LEN_W-1:0] add1;
  input wire [LEN_W-1:0] sub0;
  input wire [LEN_W-1:0] sub1;
  input wire [ROOM_W-1:0] sum;
  input wire [ROOM_W-1:0] carry;

  localparam PAD_W = ROOM_W - LEN_W;

  wire [ROOM_W-1:0] total = sum + carry;
  wire [ROOM_W-1:0] expect_total = base + {{PAD_W{1'b0}}, add0} + {{PAD_W{1'b0}}, add1} -
      {{PAD_W{1'b0}}, sub0} - {{PAD_W{1'b0}}, sub1};

  // the pair carries the forwarded room modulo 2^ROOM_W
  generate
    if (ASSUME) begin : g_assume
      always @(*) begin
        assume (total == expect_total);
      end
    end else begin : g_assert
      always @(*) begin
        assert (total == expect_total);
      end
    end
  endgenerate

endmodule
