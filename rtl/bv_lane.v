module bv_lane #(
    parameter REQ_W = 8,
    parameter OUT_W = 8,
    parameter DEPTH = 6
) (
    clk,
    rst_n,
    s0_gate_en,
    credit_gate_en,
    gate_force,
    init_done,
    in_valid,
    in_data,
    in_ready,
    accept,
    valid_s0,
    data_s0,
    out_wr_en,
    out_wr_data,
    out_valid,
    out_ready,
    out_data,
    taken
);

  input clk;
  input rst_n;
  input s0_gate_en;
  input credit_gate_en;
  input gate_force;
  input init_done;
  input in_valid;
  input [REQ_W-1:0] in_data;
  output in_ready;
  output accept;
  output reg valid_s0;
  output reg [REQ_W-1:0] data_s0;
  input out_wr_en;
  input [OUT_W-1:0] out_wr_data;
  output out_valid;
  input out_ready;
  output [OUT_W-1:0] out_data;
  output taken;

  wire ready;
  wire fifo_empty;
  wire s0_gclk;

  assign accept = in_valid && ready;
  assign taken  = out_valid && out_ready;

  // s0 register, valid on the free clock and payload behind the gate
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s0 <= 1'b0;
    end else if (accept || valid_s0) begin
      valid_s0 <= accept;
    end
  end

  bv_clk_gate u_s0_gate (
      .clk(clk),
      .en(s0_gate_en),
      .test_en(1'b0),
      .gclk(s0_gclk)
  );

  always @(posedge s0_gclk or negedge rst_n) begin
    if (!rst_n) begin
      data_s0 <= {REQ_W{1'b0}};
    end else if (accept) begin
      data_s0 <= in_data;
    end
  end

  // credits cover every operation between accept and the output transfer
  bv_credit #(
      .DEPTH(DEPTH)
  ) u_credit (
      .clk      (clk),
      .rst_n    (rst_n),
      .gate_en  (credit_gate_en),
      .init_done(init_done),
      .accept   (accept),
      .taken    (taken),
      .ready    (ready)
  );

  // output fifo, the credits keep it from filling
  bv_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .gate_force(gate_force),
      .wr_en     (out_wr_en),
      .wr_data   (out_wr_data),
      .rd_en     (taken),
      .rd_data   (out_data),
      .empty     (fifo_empty)
  );

  assign in_ready  = ready;
  assign out_valid = !fifo_empty;

endmodule
