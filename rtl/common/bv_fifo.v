module bv_fifo (
    clk,
    rst_n,
    gate_force,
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
  input gate_force;
  input wr_en;
  input [WIDTH-1:0] wr_data;
  input rd_en;
  output [WIDTH-1:0] rd_data;
  output empty;

  reg head_valid;
  reg [WIDTH-1:0] head_data;
  reg [PTR_W-1:0] wr_ptr;
  reg [PTR_W-1:0] rd_ptr;
  reg [STORE_COUNT_W-1:0] store_count;

  wire head_free;
  wire store_empty;
  wire bypass;
  wire store_wr;
  wire store_rd;
  wire [STORE_DEPTH*WIDTH-1:0] store_flat;
  wire [STORE_DEPTH-1:0] slot_wr;

  // head slot and bypass
  assign head_free = !head_valid || rd_en;
  assign store_empty = (store_count == {STORE_COUNT_W{1'b0}});
  assign bypass = (FALL_THROUGH != 0) && head_free && store_empty && wr_en;
  assign store_wr = wr_en && !bypass;
  assign store_rd = head_free && !store_empty;

  // head and pointers, enabled by a write, a read or an entry behind an empty head
  wire ctrl_gate_en;
  wire ctrl_gclk;

  assign ctrl_gate_en = gate_force || wr_en || rd_en || (!head_valid && !store_empty);

  bv_clk_gate u_ctrl_gate (
      .clk(clk),
      .en(ctrl_gate_en),
      .test_en(1'b0),
      .gclk(ctrl_gclk)
  );

  always @(posedge ctrl_gclk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
    end else if (rd_en || store_rd || bypass) begin
      head_valid <= store_rd || bypass;
    end
  end

  always @(posedge ctrl_gclk or negedge rst_n) begin
    if (!rst_n) begin
      head_data <= {WIDTH{1'b0}};
    end else if (store_rd || bypass) begin
      head_data <= store_rd ? store_flat[rd_ptr*WIDTH+:WIDTH] : wr_data;
    end
  end

  always @(posedge ctrl_gclk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= {PTR_W{1'b0}};
    end else if (store_wr) begin
      wr_ptr <= (wr_ptr == LAST_SLOT) ? {PTR_W{1'b0}} : wr_ptr + 1'b1;
    end
  end

  always @(posedge ctrl_gclk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr <= {PTR_W{1'b0}};
    end else if (store_rd) begin
      rd_ptr <= (rd_ptr == LAST_SLOT) ? {PTR_W{1'b0}} : rd_ptr + 1'b1;
    end
  end

  always @(posedge ctrl_gclk or negedge rst_n) begin
    if (!rst_n) begin
      store_count <= {STORE_COUNT_W{1'b0}};
    end else if (store_wr != store_rd) begin
      store_count <= store_wr ? store_count + 1'b1 : store_count - 1'b1;
    end
  end

  // storage behind the head, each entry gated by the write pointer decode
  wire [STORE_DEPTH-1:0] slot_gate_en;

  genvar slot;
  generate
    for (slot = 0; slot < STORE_DEPTH; slot = slot + 1) begin : g_slot
      localparam [PTR_W-1:0] SLOT_ID = slot;

      wire gclk;
      reg [WIDTH-1:0] data;

      assign slot_wr[slot] = store_wr && (wr_ptr == SLOT_ID);
      assign slot_gate_en[slot] = gate_force || (wr_en && (wr_ptr == SLOT_ID));

      bv_clk_gate u_gate (
          .clk(clk),
          .en(slot_gate_en[slot]),
          .test_en(1'b0),
          .gclk(gclk)
      );

      always @(posedge gclk) begin
        if (slot_wr[slot]) begin
          data <= wr_data;
        end
      end

      assign store_flat[slot*WIDTH+:WIDTH] = data;
    end
  endgenerate

  assign rd_data = head_data;
  assign empty   = !head_valid;

endmodule
