module bv_sched_rr #(
    parameter N = 8,
    parameter PTR_W = 3
) (
    req,
    ptr,
    grant
);

  input [N-1:0] req;
  input [PTR_W-1:0] ptr;
  output [N-1:0] grant;

  // members after the pointer
  wire [N-1:0] after_ptr;

  assign after_ptr[0] = 1'b0;

  genvar i;
  generate
    for (i = 1; i < N; i = i + 1) begin : g_after
      localparam [31:0] INDEX = i;

      assign after_ptr[i] = ({{(32 - PTR_W) {1'b0}}, ptr} < INDEX);
    end
  endgenerate

  // first request after the pointer
  wire [N-1:0] upper_req;
  wire [N-1:0] upper_grant;
  wire [N-1:0] wrap_grant;

  assign upper_req = req & after_ptr;
  assign upper_grant = upper_req & (~upper_req + 1'b1);
  assign wrap_grant = req & (~req + 1'b1);

  assign grant = (|upper_req) ? upper_grant : wrap_grant;

endmodule
