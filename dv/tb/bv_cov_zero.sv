module bv_cov_zero (
    clk,
    rst_n
);

  input clk;
  input rst_n;

  reg reset_entered;
  reg reset_released;

  initial begin
    reset_entered = 1'b0;
    reset_released = 1'b0;
  end

  // the input may already rise at time zero, from its random start value, so
  // only a rise after a fall releases the first reset
  always @(negedge rst_n) begin
    reset_entered <= 1'b1;
  end

  // zero every count of the model at the first release of rst_core_n. The two
  // synchronizer edges after it still hold the units in reset from known
  // values, so their reset arms and the synchronizer itself keep counting.
  always @(posedge rst_n) begin
    if (reset_entered && !reset_released) begin
      $c("vlSymsp->_vm_contextp__->coveragep()->zero();");
      reset_released <= 1'b1;
    end
  end

  // make coverage needs 0 of the first and more than 0 of the second in every
  // data file
  c_count_before_release :
  cover property (@(negedge rst_n) !reset_released);

  c_count_after_release :
  cover property (@(posedge clk) reset_released);

endmodule

bind bv_top bv_cov_zero u_cov_zero (
    .clk  (clk_core),
    .rst_n(rst_core_n)
);

// a bind whose target is not in the build is ignored, so one file serves both benches
bind bv_sched_top bv_cov_zero u_cov_zero (
    .clk  (clk_core),
    .rst_n(rst_core_n)
);
