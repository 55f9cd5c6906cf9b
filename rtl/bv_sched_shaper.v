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
  // whole bytes of a sum, above the fraction
  localparam HIGH_W = SUM_W - FRAC_W;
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

  // charge terms of each port
  wire [NUM_QUEUES-1:0] queue_named;
  wire [NUM_PORTS*HIGH_W-1:0] port_len_term;
  wire [NUM_PORTS*HIGH_W-1:0] port_overhead_term;
  wire [NUM_PORTS*BYTES_W-1:0] port_burst_left;

  genvar p;
  genvar q;
  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_port
      wire [QUEUE_W-1:0] charge_queue;
      wire [LEN_W-1:0] charge_len;
      wire [OVERHEAD_W-1:0] overhead;
      wire [NUM_PRIOS*BURST_W-1:0] bursts;
      wire [NUM_PRIOS-1:0] named;

      assign charge_queue = arb_charge_queue[p*QUEUE_W+:QUEUE_W];
      assign charge_len = arb_charge_len[p*LEN_W+:LEN_W];
      assign overhead = cfg_overhead[p*OVERHEAD_W+:OVERHEAD_W];
      assign bursts = cfg_burst[p*NUM_PRIOS*BURST_W+:NUM_PRIOS*BURST_W];

      // queue named by the report, valid or not
      for (q = 0; q < NUM_PRIOS; q = q + 1) begin : g_prio
        localparam [31:0] PRIO = q;

        assign named[q] = (charge_queue == PRIO[QUEUE_W-1:0]);
      end

      assign queue_named[p*NUM_PRIOS+:NUM_PRIOS] = named;

      // the length is inverted and completed by the carry-in of each queue. The overhead is a
      // register, so its negation is formed here, off the path of the report.
      assign port_len_term[p*HIGH_W+:HIGH_W] = ~{{(HIGH_W - LEN_W) {1'b0}}, charge_len};
      assign port_overhead_term[p*HIGH_W+:HIGH_W] = {HIGH_W{1'b0}} -
          {{(HIGH_W - OVERHEAD_W) {1'b0}}, overhead};

      // burst of the named queue
      reg [BURST_W-1:0] charge_burst;
      integer k;

      always @(*) begin
        charge_burst = {BURST_W{1'b0}};
        for (k = 0; k < NUM_PRIOS; k = k + 1) begin
          charge_burst = charge_burst | (bursts[k*BURST_W+:BURST_W] & {BURST_W{named[k]}});
        end
      end

      // B - L - O in whole bytes, never below the floor
      assign port_burst_left[p*BYTES_W+:BYTES_W] = {1'b0, charge_burst} -
          {{(BYTES_W - LEN_W) {1'b0}}, charge_len} - {{(BYTES_W - OVERHEAD_W) {1'b0}}, overhead};
    end
  endgenerate

  genvar i;
  generate
    for (i = 0; i < NUM_QUEUES; i = i + 1) begin : g_queue
      localparam PORT = i / NUM_PRIOS;

      wire shape_en;
      wire [RATE_W-1:0] rate;
      wire [BURST_W-1:0] burst;
      wire charge;
      reg [TOKEN_W-1:0] tokens;

      assign shape_en = cfg_shape_en[i];
      assign rate = cfg_rate[i*RATE_W+:RATE_W];
      assign burst = cfg_burst[i*BURST_W+:BURST_W];
      assign charge = arb_charge_valid[PORT] && queue_named[i];

      // refill T + r
      wire [ SUM_W-1:0] refill;
      wire [HIGH_W-1:0] refill_high;

      assign refill = {tokens[TOKEN_W-1], tokens} + {{(SUM_W - RATE_W) {1'b0}}, rate};
      assign refill_high = refill[SUM_W-1:FRAC_W];

      // T + r - C on the whole bytes, through one carry-save row
      wire [HIGH_W-1:0] len_term;
      wire [HIGH_W-1:0] overhead_term;
      wire [HIGH_W-1:0] row_sum;
      wire [HIGH_W-1:0] row_carry;
      wire [HIGH_W-1:0] charged_high;
      wire [ SUM_W-1:0] charged_sum;

      assign len_term = port_len_term[PORT*HIGH_W+:HIGH_W];
      assign overhead_term = port_overhead_term[PORT*HIGH_W+:HIGH_W];
      assign row_sum = refill_high ^ len_term ^ overhead_term;
      assign row_carry = {
        (refill_high[HIGH_W-2:0] & len_term[HIGH_W-2:0]) |
            (refill_high[HIGH_W-2:0] & overhead_term[HIGH_W-2:0]) |
            (len_term[HIGH_W-2:0] & overhead_term[HIGH_W-2:0]),
        1'b1
      };
      assign charged_high = row_sum + row_carry;
      assign charged_sum = {charged_high, refill[FRAC_W-1:0]};

      // only the charged sum can pass the floor
      wire under_floor;
      wire [TOKEN_W-1:0] charged_tokens;

      assign under_floor = charged_sum[SUM_W-1] && !charged_sum[SUM_W-2];
      assign charged_tokens = under_floor ? TOKEN_FLOOR : charged_sum[TOKEN_W-1:0];

      // burst cap
      wire over_burst;
      wire [BYTES_W-1:0] burst_left;
      wire [TOKEN_W-1:0] burst_tokens;
      wire [TOKEN_W-1:0] tokens_next;

      assign over_burst = !refill[SUM_W-1] &&
          (refill[SUM_W-2:FRAC_W] >= {{(LEVEL_W - BURST_W) {1'b0}}, burst});
      assign burst_left = charge ? port_burst_left[PORT*BYTES_W+:BYTES_W] : {1'b0, burst};
      assign burst_tokens = {
        {(LEVEL_W - BYTES_W) {burst_left[BYTES_W-1]}}, burst_left, {FRAC_W{1'b0}}
      };
      assign tokens_next = over_burst ? burst_tokens
          : charge ? charged_tokens : refill[TOKEN_W-1:0];

      // a full bucket without a charge keeps its value
      wire at_burst;
      wire tokens_en;

      assign at_burst  = (tokens == {{(TOKEN_W - BURST_W - FRAC_W) {1'b0}}, burst, {FRAC_W{1'b0}}});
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
