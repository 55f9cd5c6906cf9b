module bv_clk_gate (
    clk,
    en,
    test_en,
    gclk
);

  input clk;
  input en;
  input test_en;
  output gclk;

`ifdef BV_ASAP7

  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (en),
      .SE  (test_en),
      .GCLK(gclk)
  );

`else

  // enable latch, transparent while the clock is low
  reg en_latched;

  always @(*) begin
    if (!clk) begin
      en_latched = en | test_en;
    end
  end

  assign gclk = clk & en_latched;

`endif

endmodule
