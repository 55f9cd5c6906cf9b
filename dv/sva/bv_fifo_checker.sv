module bv_fifo_checker (
    clk,
    rst_n,
    wr_en,
    rd_en,
    empty,
    rd_data,
    head_valid,
    store_count
);

  parameter WIDTH = 8;
  parameter DEPTH = 4;

  localparam STORE_COUNT_W = $clog2(DEPTH);
  localparam [31:0] STORE_DEPTH = DEPTH - 1;
  localparam [STORE_COUNT_W-1:0] STORE_FULL = STORE_DEPTH[STORE_COUNT_W-1:0];

  input clk;
  input rst_n;
  input wr_en;
  input rd_en;
  input empty;
  input [WIDTH-1:0] rd_data;
  input head_valid;
  input [STORE_COUNT_W-1:0] store_count;

  // the head register plus DEPTH - 1 entries behind it
  wire full;

  assign full = head_valid && (store_count == STORE_FULL);

  // flops start random in simulation and take reset only at the first edge that sees it, so nothing
  // is checked before reset has been applied once
  reg reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  wire checking;

  assign checking = rst_n && reset_seen;

  // a full fifo takes a write only in the cycle it is read
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!checking) !(wr_en && full && !rd_en))
  else $error("bv_fifo: write while full");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!checking) !(rd_en && empty))
  else $error("bv_fifo: read while empty");

  // the head of the previous cycle, for the hold check
  reg held;
  reg [WIDTH-1:0] held_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= 1'b0;
      held_data <= {WIDTH{1'b0}};
    end else begin
      held <= !empty && !rd_en;
      held_data <= rd_data;
    end
  end

  a_head_holds :
  assert property (@(posedge clk) disable iff (!checking) held |-> !empty && (rd_data == held_data))
  else $error("bv_fifo: head changed without a read");

  // the count can pass its depth only when the depth is not a power of two
  generate
    if (DEPTH < (1 << STORE_COUNT_W)) begin : g_store_range
      a_store_in_range :
      assert property (@(posedge clk) disable iff (!checking) store_count <= STORE_FULL)
      else $error("bv_fifo: storage count past its depth");
    end
  endgenerate

  a_store_behind_head :
  assert property (@(posedge clk) disable iff (!checking) (store_count != 0) |-> head_valid)
  else $error("bv_fifo: entries behind an empty head");

  a_depth_at_least_two :
  assert property (@(posedge clk) DEPTH >= 2)
  else $error("bv_fifo: DEPTH below 2");

endmodule

bind bv_fifo bv_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_bv_fifo_checker (
    .clk(clk),
    .rst_n(rst_n),
    .wr_en(wr_en),
    .rd_en(rd_en),
    .empty(empty),
    .rd_data(rd_data),
    .head_valid(head_valid),
    .store_count(store_count)
);
