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

  // held open, so every gated register clocks in every cycle and keeps its own enable
  assign gclk = clk;

endmodule
