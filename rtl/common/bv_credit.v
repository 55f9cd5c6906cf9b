module bv_credit (
    clk,
    rst_n,
    gate_en,
    init_done,
    accept,
    taken,
    ready
);

  parameter DEPTH = 6;

  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam [COUNT_W-1:0] LIMIT = DEPTH[COUNT_W-1:0];

  input clk;
  input rst_n;
  input gate_en;
  input init_done;
  input accept;
  input taken;
  output ready;

  wire gclk;

  bv_clk_gate u_gate (
      .clk(clk),
      .en(gate_en),
      .test_en(1'b0),
      .gclk(gclk)
  );

  // operations accepted and not yet taken from the output
  reg  [COUNT_W-1:0] used;
  wire [COUNT_W-1:0] used_next;

  assign used_next = used + accept - taken;

  always @(posedge gclk or negedge rst_n) begin
    if (!rst_n) begin
      used <= {COUNT_W{1'b0}};
    end else if (accept != taken) begin
      used <= used_next;
    end
  end

  // A raised ready holds while the count stands still, so it is reloaded only
  // when the count moves or while it is low.
  reg ready_q;

  always @(posedge gclk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else if (accept || taken || !ready_q) begin
      ready_q <= init_done && (used_next < LIMIT);
    end
  end

  assign ready = ready_q;

endmodule
