module bv_fifo (
    clk,
    rst_n,
    wr_en,
    wr_data,
    rd_en,
    rd_data,
    empty
);

  parameter WIDTH = 8;
  parameter DEPTH = 4;
  parameter FALL_THROUGH = 1;

  localparam STORE_DEPTH = DEPTH - 1;
  localparam PTR_W = (STORE_DEPTH > 1) ? $clog2(STORE_DEPTH) : 1;
  localparam STORE_COUNT_W = $clog2(STORE_DEPTH + 1);
  localparam [31:0] LAST_SLOT_VALUE = STORE_DEPTH - 1;
  localparam [PTR_W-1:0] LAST_SLOT = LAST_SLOT_VALUE[PTR_W-1:0];

  input clk;
  input rst_n;
  input wr_en;
  input [WIDTH-1:0] wr_data;
  input rd_en;
  output [WIDTH-1:0] rd_data;
  output empty;

  reg head_valid;
  reg [WIDTH-1:0] head_data;
  reg [WIDTH-1:0] store[0:STORE_DEPTH-1];
  reg [PTR_W-1:0] wr_ptr;
  reg [PTR_W-1:0] rd_ptr;
  reg [STORE_COUNT_W-1:0] store_count;

  wire head_free;
  wire store_empty;
  wire bypass;
  wire store_wr;
  wire store_rd;

  // head slot and bypass
  assign head_free = !head_valid || rd_en;
  assign store_empty = (store_count == {STORE_COUNT_W{1'b0}});
  assign bypass = (FALL_THROUGH != 0) && head_free && store_empty && wr_en;
  assign store_wr = wr_en && !bypass;
  assign store_rd = head_free && !store_empty;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
    end else if (head_free) begin
      head_valid <= store_rd || bypass;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_data <= {WIDTH{1'b0}};
    end else if (store_rd || bypass) begin
      head_data <= store_rd ? store[rd_ptr] : wr_data;
    end
  end

  // storage behind the head
  genvar slot;
  generate
    for (slot = 0; slot < STORE_DEPTH; slot = slot + 1) begin : g_slot
      always @(posedge clk) begin
        if (store_wr && (wr_ptr == slot)) begin
          store[slot] <= wr_data;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= {PTR_W{1'b0}};
    end else if (store_wr) begin
      wr_ptr <= (wr_ptr == LAST_SLOT) ? {PTR_W{1'b0}} : wr_ptr + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr <= {PTR_W{1'b0}};
    end else if (store_rd) begin
      rd_ptr <= (rd_ptr == LAST_SLOT) ? {PTR_W{1'b0}} : rd_ptr + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_count <= {STORE_COUNT_W{1'b0}};
    end else if (store_wr != store_rd) begin
      store_count <= store_wr ? store_count + 1'b1 : store_count - 1'b1;
    end
  end

  assign rd_data = head_data;
  assign empty   = !head_valid;

endmodule
