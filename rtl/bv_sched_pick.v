module bv_sched_pick #(
    parameter N = 8,
    parameter PTR_W = 3
) (
    eligible,
    strict,
    positive,
    boost,
    ptr,
    grant,
    dwrr,
    refill
);

  input [N-1:0] eligible;
  input [N-1:0] strict;
  input [N-1:0] positive;
  input [N-1:0] boost;
  input [PTR_W-1:0] ptr;
  output [N-1:0] grant;
  output dwrr;
  output refill;

  wire [N-1:0] strict_req;
  wire [N-1:0] strict_rev;
  wire [N-1:0] strict_rev_low;
  wire [N-1:0] strict_grant;
  wire [N-1:0] dwrr_req;
  wire [N-1:0] positive_req;
  wire [N-1:0] boost_req;
  wire [N-1:0] positive_grant;
  wire [N-1:0] boost_grant;
  wire [N-1:0] any_grant;
  wire has_strict;
  wire has_positive;
  wire has_boost;

  // the highest strict member is the lowest set bit of the reversed vector
  assign strict_req = eligible & strict;

  genvar i;
  generate
    for (i = 0; i < N; i = i + 1) begin : g_rev
      assign strict_rev[i]   = strict_req[N-1-i];
      assign strict_grant[i] = strict_rev_low[N-1-i];
    end
  endgenerate

  assign strict_rev_low = strict_rev & (~strict_rev + 1'b1);

  // rotate-priority picks
  assign dwrr_req = eligible & ~strict;
  assign positive_req = dwrr_req & positive;
  assign boost_req = dwrr_req & boost;

  bv_sched_rr #(
      .N(N),
      .PTR_W(PTR_W)
  ) u_rr_positive (
      .req  (positive_req),
      .ptr  (ptr),
      .grant(positive_grant)
  );

  bv_sched_rr #(
      .N(N),
      .PTR_W(PTR_W)
  ) u_rr_boost (
      .req  (boost_req),
      .ptr  (ptr),
      .grant(boost_grant)
  );

  bv_sched_rr #(
      .N(N),
      .PTR_W(PTR_W)
  ) u_rr_any (
      .req  (dwrr_req),
      .ptr  (ptr),
      .grant(any_grant)
  );

  // grant select and flags
  assign has_strict = |strict_req;
  assign has_positive = |positive_req;
  assign has_boost = |boost_req;

  assign grant = has_strict ? strict_grant :
                 has_positive ? positive_grant :
                 has_boost ? boost_grant : any_grant;

  assign dwrr = !has_strict;
  assign refill = !has_strict && !has_positive;

endmodule
