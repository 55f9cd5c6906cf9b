module bv_sched_shaper_formal (
    clk,
    rst_n,
    cfg_shape_en,
    cfg_rate,
    cfg_burst,
    cfg_overhead,
    arb_charge_valid,
    arb_charge_queue,
    arb_charge_len
);

  localparam NUM_PORTS = 2;
  localparam NUM_PRIOS = 4;

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_sched_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NUM_QUEUES = NUM_PORTS * NUM_PRIOS;
  // two bits above the tokens, so no sum of the harness wraps
  localparam WIDE_W = TOKEN_W + 2;
  localparam signed [WIDE_W-1:0] TOKEN_FLOOR = -(40'sd1 <<< (TOKEN_W - 1));
  localparam signed [WIDE_W-1:0] BURST_MAX = ((40'sd1 <<< BURST_W) - 40'sd1) <<< FRAC_W;

  input wire clk;
  input wire rst_n;
  input wire [NUM_QUEUES-1:0] cfg_shape_en;
  input wire [NUM_QUEUES*RATE_W-1:0] cfg_rate;
  input wire [NUM_QUEUES*BURST_W-1:0] cfg_burst;
  input wire [NUM_PORTS*OVERHEAD_W-1:0] cfg_overhead;
  input wire [NUM_PORTS-1:0] arb_charge_valid;
  input wire [NUM_PORTS*QUEUE_W-1:0] arb_charge_queue;
  input wire [NUM_PORTS*LEN_W-1:0] arb_charge_len;

  wire [NUM_QUEUES-1:0] shaper_conform;
  wire [NUM_QUEUES*TOKEN_W-1:0] shaper_tokens;

  bv_sched_shaper #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PRIOS(NUM_PRIOS)
  ) u_shaper (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_shape_en    (cfg_shape_en),
      .cfg_rate        (cfg_rate),
      .cfg_burst       (cfg_burst),
      .cfg_overhead    (cfg_overhead),
      .arb_charge_valid(arb_charge_valid),
      .arb_charge_queue(arb_charge_queue),
      .arb_charge_len  (arb_charge_len),
      .shaper_conform  (shaper_conform),
      .shaper_tokens   (shaper_tokens)
  );

  // reset in the first cycle only
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end

  genvar i;
  generate
    for (i = 0; i < NUM_QUEUES; i = i + 1) begin : g_queue
      localparam PORT = i / NUM_PRIOS;
      localparam [31:0] PRIO_WORD = i % NUM_PRIOS;
      localparam [QUEUE_W-1:0] PRIO_ID = PRIO_WORD[QUEUE_W-1:0];

      wire [TOKEN_W-1:0] flop = shaper_tokens[i*TOKEN_W+:TOKEN_W];
      wire signed [WIDE_W-1:0] tokens = $signed({{(WIDE_W - TOKEN_W) {flop[TOKEN_W-1]}}, flop});
      wire signed [WIDE_W-1:0] rate = $signed(
          {{(WIDE_W - RATE_W) {1'b0}}, cfg_rate[i*RATE_W+:RATE_W]}
      );

      // a report of non-zero length for this queue, with the overhead of its port
      wire charged = arb_charge_valid[PORT] && (arb_charge_queue[PORT*QUEUE_W+:QUEUE_W] == PRIO_ID);
      wire [LEN_W:0] cost_bytes = {1'b0, arb_charge_len[PORT*LEN_W+:LEN_W]} +
          {{(LEN_W + 1 - OVERHEAD_W) {1'b0}}, cfg_overhead[PORT*OVERHEAD_W+:OVERHEAD_W]};
      wire signed [WIDE_W-1:0] cost = $signed(
          {{(WIDE_W - LEN_W - 1 - FRAC_W) {1'b0}}, cost_bytes, {FRAC_W{1'b0}}}
      );

      // the cycle before
      reg charged_before;
      reg signed [WIDE_W-1:0] tokens_before;
      reg signed [WIDE_W-1:0] rate_before;
      reg signed [WIDE_W-1:0] cost_before;

      always @(posedge clk) begin
        charged_before <= cfg_shape_en[i] && charged && (arb_charge_len[PORT*LEN_W+:LEN_W] != 0);
        tokens_before <= tokens;
        rate_before <= rate;
        cost_before <= cost;
      end

      always @(*) begin
        if (started && rst_n) begin
          // at or below the largest burst
          assert (tokens <= BURST_MAX);

          // a charge never lifts the tokens past their refill, so they cannot wrap at the floor,
          // and one that would take them below the floor leaves them on it
          if (charged_before) begin
            assert (tokens <= tokens_before + rate_before);
            if (tokens_before + rate_before - cost_before <= TOKEN_FLOOR) begin
              assert (tokens == TOKEN_FLOOR);
            end
          end

          // conforms when shaping is off or the tokens are zero or more
          assert (shaper_conform[i] == (!cfg_shape_en[i] || tokens >= 0));
        end
      end
    end
  endgenerate

endmodule
