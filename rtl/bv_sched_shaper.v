module bv_sched_shaper #(
    parameter NUM_PORTS = 4,
    parameter NUM_PRIOS = 8
) (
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

  `include "bv_sched_defs.vh"

  // the widths include also needs NUM_CELLS, which this unit does not have
  localparam NUM_QUEUES = NUM_PORTS * NUM_PRIOS;

  // one sign bit above the tokens holds every sum before saturation
  localparam SUM_W = TOKEN_W + 1;
  localparam LEVEL_W = TOKEN_W - FRAC_W;
  localparam BYTES_W = BURST_W + 1;
  localparam [TOKEN_W-1:0] TOKEN_FLOOR = {1'b1, {(TOKEN_W - 1) {1'b0}}};

  input clk;
  input rst_n;
  input [NUM_QUEUES-1:0] cfg_shape_en;
  input [NUM_QUEUES*RATE_W-1:0] cfg_rate;
  input [NUM_QUEUES*BURST_W-1:0] cfg_burst;
  input [NUM_PORTS*OVERHEAD_W-1:0] cfg_overhead;
  input [NUM_PORTS-1:0] arb_charge_valid;
  input [NUM_PORTS*QUEUE_W-1:0] arb_charge_queue;
  input [NUM_PORTS*LEN_W-1:0] arb_charge_len;
  output [NUM_QUEUES-1:0] shaper_conform;
  output [NUM_QUEUES*TOKEN_W-1:0] shaper_tokens;

  genvar i;
  generate
    for (i = 0; i < NUM_QUEUES; i = i + 1) begin : g_queue
      localparam PORT = i / NUM_PRIOS;
      localparam [31:0] PRIO = i % NUM_PRIOS;
      localparam [QUEUE_W-1:0] PRIO_ID = PRIO[QUEUE_W-1:0];

      wire shape_en;
      wire [RATE_W-1:0] rate;
      wire [BURST_W-1:0] burst;
      wire charge;
      wire [LEN_W-1:0] charge_len;
      wire [OVERHEAD_W-1:0] charge_overhead;
      reg [TOKEN_W-1:0] tokens;

      assign shape_en = cfg_shape_en[i];
      assign rate = cfg_rate[i*RATE_W+:RATE_W];
      assign burst = cfg_burst[i*BURST_W+:BURST_W];

      // charge of this queue
      assign charge = arb_charge_valid[PORT] &&
          (arb_charge_queue[PORT*QUEUE_W+:QUEUE_W] == PRIO_ID);
      assign charge_len = {LEN_W{charge}} & arb_charge_len[PORT*LEN_W+:LEN_W];
      assign charge_overhead = {OVERHEAD_W{charge}} & cfg_overhead[PORT*OVERHEAD_W+:OVERHEAD_W];

      // operands, the charge terms inverted so that the carry-ins complete the negation
      wire [SUM_W-1:0] token_term;
      wire [SUM_W-1:0] rate_term;
      wire [SUM_W-1:0] len_term;
      wire [SUM_W-1:0] overhead_term;
      wire [SUM_W-1:0] burst_term;

      assign token_term = {tokens[TOKEN_W-1], tokens};
      assign rate_term = {{(SUM_W - RATE_W) {1'b0}}, rate};
      assign len_term = ~{{(SUM_W - LEN_W - FRAC_W) {1'b0}}, charge_len, {FRAC_W{1'b0}}};
      assign overhead_term = ~{{(SUM_W - OVERHEAD_W - FRAC_W) {1'b0}}, charge_overhead, {FRAC_W{1'b0}}};
      assign burst_term = ~{{(SUM_W - BURST_W - FRAC_W) {1'b0}}, burst, {FRAC_W{1'b0}}};

      // T + r - C through two carry-save rows
      wire [SUM_W-1:0] row1_sum;
      wire [SUM_W-1:0] row1_carry;
      wire [SUM_W-1:0] row2_sum;
      wire [SUM_W-1:0] row2_carry;
      wire [SUM_W-1:0] charged_sum;

      assign row1_sum = token_term ^ rate_term ^ len_term;
      assign row1_carry = {
        (token_term[SUM_W-2:0] & rate_term[SUM_W-2:0]) |
            (token_term[SUM_W-2:0] & len_term[SUM_W-2:0]) |
            (rate_term[SUM_W-2:0] & len_term[SUM_W-2:0]),
        1'b1
      };
      assign row2_sum = row1_sum ^ row1_carry ^ overhead_term;
      assign row2_carry = {
        (row1_sum[SUM_W-2:0] & row1_carry[SUM_W-2:0]) |
            (row1_sum[SUM_W-2:0] & overhead_term[SUM_W-2:0]) |
            (row1_carry[SUM_W-2:0] & overhead_term[SUM_W-2:0]),
        1'b1
      };
      assign charged_sum = row2_sum + row2_carry;

      // T + r >= B from the sign of T + r - B
      wire [SUM_W-1:0] cap_sum;
      wire [SUM_W-1:0] cap_carry;
      wire [SUM_W-1:0] cap_diff;
      wire over_burst;

      assign cap_sum = token_term ^ rate_term ^ burst_term;
      assign cap_carry = {
        (token_term[SUM_W-2:0] & rate_term[SUM_W-2:0]) |
            (token_term[SUM_W-2:0] & burst_term[SUM_W-2:0]) |
            (rate_term[SUM_W-2:0] & burst_term[SUM_W-2:0]),
        1'b1
      };
      assign cap_diff = cap_sum + cap_carry;
      assign over_burst = !cap_diff[SUM_W-1];

      // B - C in whole bytes, never below the floor
      wire [BYTES_W-1:0] burst_left;
      wire [TOKEN_W-1:0] burst_tokens;

      assign burst_left = {1'b0, burst} - {{(BYTES_W - LEN_W) {1'b0}}, charge_len} -
          {{(BYTES_W - OVERHEAD_W) {1'b0}}, charge_overhead};
      assign burst_tokens = {
        {(LEVEL_W - BYTES_W) {burst_left[BYTES_W-1]}}, burst_left, {FRAC_W{1'b0}}
      };

      // floor clamp and burst select
      wire under_floor;
      wire [TOKEN_W-1:0] charged_tokens;
      wire [TOKEN_W-1:0] tokens_next;
      wire at_burst;
      wire tokens_en;

      assign under_floor = charged_sum[SUM_W-1] && !charged_sum[SUM_W-2];
      assign charged_tokens = under_floor ? TOKEN_FLOOR : charged_sum[TOKEN_W-1:0];
      assign tokens_next = over_burst ? burst_tokens : charged_tokens;

      // a full bucket without a charge keeps its value
      assign at_burst = (tokens == {{(TOKEN_W - BURST_W - FRAC_W) {1'b0}}, burst, {FRAC_W{1'b0}}});
      assign tokens_en = shape_en && (charge || !at_burst);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tokens <= {TOKEN_W{1'b0}};
        end else if (tokens_en) begin
          tokens <= tokens_next;
        end
      end

      assign shaper_tokens[i*TOKEN_W+:TOKEN_W] = tokens;
      assign shaper_conform[i] = !shape_en || !tokens[TOKEN_W-1];
    end
  endgenerate

endmodule
