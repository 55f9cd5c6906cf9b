module bv_ram_1r1w (
    clk,
    gate_force,
    wr_en,
    wr_addr,
    wr_data,
    rd_en,
    rd_addr,
    rd_data
);

  parameter WIDTH = 32;
  parameter DEPTH = 64;

  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  // an array above FLOP_BITS is a plain array, for a RAM macro the integrator supplies
  localparam FLOP_BITS = 4096;

  input clk;
  input gate_force;
  input wr_en;
  input [ADDR_W-1:0] wr_addr;
  input [WIDTH-1:0] wr_data;
  input rd_en;
  input [ADDR_W-1:0] rd_addr;
  output reg [WIDTH-1:0] rd_data;

  wire [WIDTH-1:0] rd_word;

  genvar word;
  generate
    if (WIDTH * DEPTH <= FLOP_BITS) begin : g_flops
      wire [DEPTH-1:0] word_wr;
      wire [DEPTH-1:0] word_gate_en;
      wire [DEPTH*WIDTH-1:0] words;

      // one gate per word, so a write clocks only the word it lands on
      for (word = 0; word < DEPTH; word = word + 1) begin : g_word
        localparam [ADDR_W-1:0] WORD_ADDR = word;

        wire word_gclk;
        reg [WIDTH-1:0] word_q;

        assign word_wr[word] = wr_en && (wr_addr == WORD_ADDR);
        assign word_gate_en[word] = gate_force || word_wr[word];

        bv_clk_gate u_gate (
            .clk    (clk),
            .en     (word_gate_en[word]),
            .test_en(1'b0),
            .gclk   (word_gclk)
        );

        always @(posedge word_gclk) begin
          if (word_wr[word]) begin
            word_q <= wr_data;
          end
        end

        assign words[word*WIDTH+:WIDTH] = word_q;
      end

      assign rd_word = words[rd_addr*WIDTH+:WIDTH];
    end else begin : g_array
      reg [WIDTH-1:0] mem[0:DEPTH-1];

      always @(posedge clk) begin
        if (wr_en) begin
          mem[wr_addr] <= wr_data;
        end
      end

      assign rd_word = mem[rd_addr];
    end
  endgenerate

  // read register, both updates are nonblocking, so a read of the address
  // being written returns the old word
  wire rd_gclk;

  bv_clk_gate u_rd_gate (
      .clk    (clk),
      .en     (gate_force || rd_en),
      .test_en(1'b0),
      .gclk   (rd_gclk)
  );

  always @(posedge rd_gclk) begin
    if (rd_en) begin
      rd_data <= rd_word;
    end
  end

endmodule
