module bv_sched_deficit (
    deficit,
    quantum,
    len,
    strict,
    empty,
    charge,
    refill,
    positive,
    boost,
    update,
    deficit_next
);

  `include "bv_sched_defs.vh"

  localparam SUM_W = DEFICIT_W + 1;
  localparam [DEFICIT_W-1:0] DEFICIT_MIN = {1'b1, {(DEFICIT_W - 1) {1'b0}}};

  input [DEFICIT_W-1:0] deficit;
  input [QUANTUM_W-1:0] quantum;
  input [LEN_W-1:0] len;
  input strict;
  input empty;
  input charge;
  input refill;
  output positive;
  output boost;
  output update;
  output [DEFICIT_W-1:0] deficit_next;

  wire [SUM_W-1:0] deficit_ext;
  wire [SUM_W-1:0] quantum_ext;
  wire [SUM_W-1:0] charge_ext;
  wire [SUM_W-1:0] boost_sum;
  wire [SUM_W-1:0] plain_sum;
  wire [SUM_W-1:0] refill_sum;
  wire plain_low;
  wire [DEFICIT_W-1:0] plain_floor;
  wire [DEFICIT_W-1:0] plain_next;
  wire [DEFICIT_W-1:0] refill_next;

  // one bit above the deficit holds every sum before the floor
  assign deficit_ext = {deficit[DEFICIT_W-1], deficit};
  assign quantum_ext = {{(SUM_W - QUANTUM_W) {1'b0}}, quantum};
  assign charge_ext = charge ? {{(SUM_W - LEN_W) {1'b0}}, len} : {SUM_W{1'b0}};

  // pick masks
  assign positive = !deficit[DEFICIT_W-1] && (|deficit);
  assign boost_sum = deficit_ext + quantum_ext;
  assign boost = !boost_sum[SUM_W-1] && (|boost_sum);

  // both refill outcomes
  assign plain_sum = deficit_ext - charge_ext;
  assign refill_sum = deficit_ext + quantum_ext - charge_ext;

  // a charge can pass the floor only without a refill. A refill names a deficit of zero
  // or less and adds a quantum of at least the largest length, so its sum stays between
  // the old deficit and the largest quantum and needs no limit at either end.
  assign plain_low = plain_sum[SUM_W-1] && !plain_sum[SUM_W-2];
  assign plain_floor = plain_low ? DEFICIT_MIN : plain_sum[DEFICIT_W-1:0];

  // clear when empty
  assign plain_next = (empty && !plain_floor[DEFICIT_W-1]) ? {DEFICIT_W{1'b0}} : plain_floor;
  assign refill_next = (empty && !refill_sum[DEFICIT_W-1]) ? {DEFICIT_W{1'b0}} : refill_sum[DEFICIT_W-1:0];

  // the refill flag comes late from the pick and selects between finished results
  assign deficit_next = refill ? refill_next : plain_next;
  assign update = !strict && (charge || refill || (empty && positive));

endmodule
