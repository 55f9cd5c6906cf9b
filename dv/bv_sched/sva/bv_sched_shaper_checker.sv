module bv_sched_shaper_checker (
    clk,
    rst_n,
    cfg_shape_en,
    cfg_rate,
    cfg_burst,
    cfg_overhead,
    arb_charge_valid,
    arb_charge_queue,
    arb_charge_len,
    shaper_conform,
    shaper_tokens
);

  parameter NUM_PORTS = 4;
  parameter NUM_PRIOS = 8;

  `include "bv_sched_defs.vh"

  localparam NUM_QUEUES = NUM_PORTS * NUM_PRIOS;
  // three bits above the tokens, so the model never wraps
  localparam MODEL_W = TOKEN_W + 3;
  localparam [MODEL_W-1:0] MODEL_FLOOR = {{(MODEL_W - TOKEN_W + 1) {1'b1}}, {(TOKEN_W - 1) {1'b0}}};
  // two bits above the tokens for the bounds, so no sum of the checker wraps
  localparam WIDE_W = TOKEN_W + 2;
  localparam signed [WIDE_W-1:0] TOKEN_FLOOR = -(40'sd1 <<< (TOKEN_W - 1));
  localparam signed [WIDE_W-1:0] BURST_MAX = ((40'sd1 <<< BURST_W) - 40'sd1) <<< FRAC_W;

  input clk;
  input rst_n;
  input [NUM_QUEUES-1:0] cfg_shape_en;
  input [NUM_QUEUES*RATE_W-1:0] cfg_rate;
  input [NUM_QUEUES*BURST_W-1:0] cfg_burst;
  input [NUM_PORTS*OVERHEAD_W-1:0] cfg_overhead;
  input [NUM_PORTS-1:0] arb_charge_valid;
  input [NUM_PORTS*QUEUE_W-1:0] arb_charge_queue;
  input [NUM_PORTS*LEN_W-1:0] arb_charge_len;
  input [NUM_QUEUES-1:0] shaper_conform;
  input [NUM_QUEUES*TOKEN_W-1:0] shaper_tokens;

  // nothing is checked before the first reset, because flops start random in simulation
  reg  reset_seen;
  wire checking;

  initial reset_seen = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  assign checking = rst_n && reset_seen;

  genvar i;
  generate
    for (i = 0; i < NUM_QUEUES; i = i + 1) begin : g_queue
      localparam PORT = i / NUM_PRIOS;
      localparam [31:0] PRIO_WORD = i % NUM_PRIOS;
      localparam [QUEUE_W-1:0] PRIO_ID = PRIO_WORD[QUEUE_W-1:0];

      wire shape_en;
      wire charge;
      wire [TOKEN_W-1:0] flop;
      wire signed [MODEL_W-1:0] tokens;
      wire signed [MODEL_W-1:0] rate;
      wire signed [MODEL_W-1:0] burst;
      wire signed [MODEL_W-1:0] cost;
      wire signed [MODEL_W-1:0] refilled;
      wire signed [MODEL_W-1:0] capped;
      wire signed [MODEL_W-1:0] charged;
      wire signed [MODEL_W-1:0] updated;

      assign shape_en = cfg_shape_en[i];
      assign charge = arb_charge_valid[PORT] &&
          (arb_charge_queue[PORT*QUEUE_W+:QUEUE_W] == PRIO_ID);
      assign flop = shaper_tokens[i*TOKEN_W+:TOKEN_W];
      assign tokens = $signed({{(MODEL_W - TOKEN_W) {flop[TOKEN_W-1]}}, flop});
      assign rate = $signed({{(MODEL_W - RATE_W) {1'b0}}, cfg_rate[i*RATE_W+:RATE_W]});
      assign burst = $signed(
          {{(MODEL_W - BURST_W - FRAC_W) {1'b0}}, cfg_burst[i*BURST_W+:BURST_W], {FRAC_W{1'b0}}}
      );
      assign cost = !charge ? {MODEL_W{1'b0}} : $signed(
          {{(MODEL_W - LEN_W - FRAC_W) {1'b0}}, arb_charge_len[PORT*LEN_W+:LEN_W], {FRAC_W{1'b0}}}
      ) + $signed(
          {
        {(MODEL_W - OVERHEAD_W - FRAC_W) {1'b0}},
        cfg_overhead[PORT*OVERHEAD_W+:OVERHEAD_W],
        {FRAC_W{1'b0}}
      }
      );

      // max(min(T + r, B) - C, floor)
      assign refilled = tokens + rate;
      assign capped = (refilled < burst) ? refilled : burst;
      assign charged = capped - cost;
      assign updated = (charged < $signed(MODEL_FLOOR)) ? $signed(MODEL_FLOOR) : charged;

      // expected tokens and the settings of the cycle before
      reg [TOKEN_W-1:0] tokens_expected;
      reg signed [MODEL_W-1:0] burst_prev;
      reg shape_prev;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tokens_expected <= {TOKEN_W{1'b0}};
          burst_prev <= {MODEL_W{1'b0}};
          shape_prev <= 1'b0;
        end else begin
          tokens_expected <= shape_en ? updated[TOKEN_W-1:0] : flop;
          burst_prev <= burst;
          shape_prev <= shape_en;
        end
      end

      a_tokens_update :
      assert property (@(posedge clk) disable iff (!checking)
          shape_prev |-> flop == tokens_expected)
      else
        $error(
            "bv_sched_shaper: queue %0d tokens %0d, expected %0d",
            i,
            tokens,
            $signed(
                tokens_expected
            )
        );

      a_tokens_hold :
      assert property (@(posedge clk) disable iff (!checking)
          !shape_prev |-> flop == tokens_expected)
      else $error("bv_sched_shaper: queue %0d tokens moved with shaping off", i);

      // a lowered burst is reached at the next edge
      a_tokens_burst :
      assert property (@(posedge clk) disable iff (!checking) shape_prev |-> tokens <= burst_prev)
      else $error("bv_sched_shaper: queue %0d tokens %0d above the burst", i, tokens);
    end
  endgenerate

  // bounds of the formal proof
  generate
    for (i = 0; i < NUM_QUEUES; i = i + 1) begin : g_bound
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

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          charged_before <= 1'b0;
        end else begin
          charged_before <= cfg_shape_en[i] && charged && (arb_charge_len[PORT*LEN_W+:LEN_W] != 0);
        end
      end

      always @(posedge clk) begin
        tokens_before <= tokens;
        rate_before   <= rate;
        cost_before   <= cost;
      end

      a_tokens_burst_max :
      assert property (@(posedge clk) disable iff (!checking) tokens <= BURST_MAX)
      else $error("bv_sched_shaper: queue %0d tokens %0d above the largest burst", i, tokens);

      // a wrap past the floor would lift the tokens by nearly 2^38
      a_tokens_charge_no_lift :
      assert property (@(posedge clk) disable iff (!checking)
          charged_before |-> tokens <= tokens_before + rate_before)
      else
        $error(
            "bv_sched_shaper: queue %0d tokens %0d after a charge from %0d",
            i,
            tokens,
            tokens_before
        );

      a_tokens_floor :
      assert property (@(posedge clk) disable iff (!checking)
          charged_before && (tokens_before + rate_before - cost_before <= TOKEN_FLOOR) |->
          tokens == TOKEN_FLOOR)
      else $error("bv_sched_shaper: queue %0d tokens %0d not held at the floor", i, tokens);

      a_conform :
      assert property (@(posedge clk) disable iff (!checking)
          shaper_conform[i] == (!cfg_shape_en[i] || tokens >= 0))
      else
        $error(
            "bv_sched_shaper: queue %0d conform %0b with tokens %0d", i, shaper_conform[i], tokens
        );
    end
  endgenerate

endmodule

bind bv_sched_shaper bv_sched_shaper_checker #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_PRIOS(NUM_PRIOS)
) u_bv_sched_shaper_checker (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_shape_en(cfg_shape_en),
    .cfg_rate(cfg_rate),
    .cfg_burst(cfg_burst),
    .cfg_overhead(cfg_overhead),
    .arb_charge_valid(arb_charge_valid),
    .arb_charge_queue(arb_charge_queue),
    .arb_charge_len(arb_charge_len),
    .shaper_conform(shaper_conform),
    .shaper_tokens(shaper_tokens)
);
