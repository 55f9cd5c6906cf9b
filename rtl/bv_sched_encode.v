module bv_sched_encode #(
    parameter N = 8,
    parameter INDEX_W = 3
) (
    onehot,
    index
);

  input [N-1:0] onehot;
  output [INDEX_W-1:0] index;

  // one-hot to index
  genvar b;
  genvar i;
  generate
    for (b = 0; b < INDEX_W; b = b + 1) begin : g_bit
      wire [N-1:0] has_bit;

      for (i = 0; i < N; i = i + 1) begin : g_member
        localparam [31:0] INDEX = i;

        assign has_bit[i] = onehot[i] && INDEX[b];
      end

      assign index[b] = |has_bit;
    end
  endgenerate

endmodule
