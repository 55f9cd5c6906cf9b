module bv_rst_sync (
    clk,
    rst_async_n,
    rst_sync_n
);

  input clk;
  input rst_async_n;
  output rst_sync_n;

  reg [1:0] sync_stages;

  always @(posedge clk or negedge rst_async_n) begin
    if (!rst_async_n) begin
      sync_stages <= 2'b00;
    end else begin
      sync_stages <= {sync_stages[0], 1'b1};
    end
  end

  assign rst_sync_n = sync_stages[1];

endmodule
