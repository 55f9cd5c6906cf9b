module bv_csr_reg (
    clk,
    rst_n,
    gate_en,
    load,
    d,
    q
);

  parameter WIDTH = 1;
  parameter [WIDTH-1:0] RESET = {WIDTH{1'b0}};

  input clk;
  input rst_n;
  input gate_en;
  input load;
  input [WIDTH-1:0] d;
  output reg [WIDTH-1:0] q;

  wire gclk;

  bv_clk_gate u_gate (
      .clk    (clk),
      .en     (gate_en),
      .test_en(1'b0),
      .gclk   (gclk)
  );

  always @(posedge gclk or negedge rst_n) begin
    if (!rst_n) begin
      q <= RESET;
    end else if (load) begin
      q <= d;
    end
  end

endmodule
