module bv_sched_arb_checker (
    clk,
    rst_n,
    cfg_enable,
    cfg_node_strict,
    cfg_node_quantum,
    cfg_queue_strict,
    cfg_queue_node,
    cfg_queue_quantum,
    backlog_nonempty,
    pause_paused,
    shaper_conform,
    arb_grant_valid,
    grant_ready,
    arb_grant_queue,
    rpt_valid,
    rpt_len,
    arb_pick_valid,
    arb_pick_queue,
    arb_charge_valid,
    arb_charge_queue,
    arb_charge_len,
    arb_queue_deficit,
    arb_node_deficit,
    arb_outstanding,
    arb_err_rpt_empty,
    arb_err_rpt_zero,
    arb_queue_update,
    arb_queue_deficit_next,
    arb_node_update,
    arb_node_deficit_next
);

  parameter NUM_PRIOS = 8;

  `include "bv_sched_defs.vh"

  localparam integer DEFICIT_LOW = -(1 << (DEFICIT_W - 1));

  input clk;
  input rst_n;
  input cfg_enable;
  input [NUM_NODES-1:0] cfg_node_strict;
  input [NUM_NODES*QUANTUM_W-1:0] cfg_node_quantum;
  input [NUM_PRIOS-1:0] cfg_queue_strict;
  input [NUM_PRIOS*NODE_W-1:0] cfg_queue_node;
  input [NUM_PRIOS*QUANTUM_W-1:0] cfg_queue_quantum;
  input [NUM_PRIOS-1:0] backlog_nonempty;
  input [NUM_PRIOS-1:0] pause_paused;
  input [NUM_PRIOS-1:0] shaper_conform;
  input arb_grant_valid;
  input grant_ready;
  input [QUEUE_W-1:0] arb_grant_queue;
  input rpt_valid;
  input [LEN_W-1:0] rpt_len;
  input arb_pick_valid;
  input [QUEUE_W-1:0] arb_pick_queue;
  input arb_charge_valid;
  input [QUEUE_W-1:0] arb_charge_queue;
  input [LEN_W-1:0] arb_charge_len;
  input [NUM_PRIOS*DEFICIT_W-1:0] arb_queue_deficit;
  input [NUM_NODES*DEFICIT_W-1:0] arb_node_deficit;
  input [OUT_CNT_W-1:0] arb_outstanding;
  input arb_err_rpt_empty;
  input arb_err_rpt_zero;
  input [NUM_PRIOS-1:0] arb_queue_update;
  input [NUM_PRIOS*DEFICIT_W-1:0] arb_queue_deficit_next;
  input [NUM_NODES-1:0] arb_node_update;
  input [NUM_NODES*DEFICIT_W-1:0] arb_node_deficit_next;

  // nothing is checked before the first reset because flops start random in simulation
  reg reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  wire checking;

  assign checking = rst_n && reset_seen;

  // signed views of the deficits
  integer queue_deficit[NUM_PRIOS];
  integer queue_quantum[NUM_PRIOS];
  integer node_deficit [NUM_NODES];
  integer node_quantum [NUM_NODES];

  always_comb begin
    for (int q = 0; q < NUM_PRIOS; q++) begin
      queue_deficit[q] = integer'($signed(arb_queue_deficit[q*DEFICIT_W+:DEFICIT_W]));
      queue_quantum[q] = integer'(cfg_queue_quantum[q*QUANTUM_W+:QUANTUM_W]);
    end
    for (int n = 0; n < NUM_NODES; n++) begin
      node_deficit[n] = integer'($signed(arb_node_deficit[n*DEFICIT_W+:DEFICIT_W]));
      node_quantum[n] = integer'(cfg_node_quantum[n*QUANTUM_W+:QUANTUM_W]);
    end
  end

  // eligibility and level rule
  logic [NUM_PRIOS-1:0] queue_eligible;
  logic [NUM_NODES-1:0] node_eligible;
  logic [NUM_NODES-1:0] node_empty;
  logic can_pick;
  logic [NODE_W-1:0] picked_node;
  integer pick_index;
  logic [NUM_PRIOS-1:0] chosen_eligible;
  logic node_strict_any;
  logic [NODE_W-1:0] node_strict_top;
  logic node_positive_any;
  logic node_boost_any;
  logic queue_strict_any;
  logic [QUEUE_W-1:0] queue_strict_top;
  logic queue_positive_any;
  logic queue_boost_any;
  logic node_refill;
  logic queue_refill;

  always_comb begin
    queue_eligible = backlog_nonempty & ~pause_paused & shaper_conform;
    node_eligible = '0;
    node_empty = '1;
    for (int q = 0; q < NUM_PRIOS; q++) begin
      if (queue_eligible[q]) node_eligible[cfg_queue_node[q*NODE_W+:NODE_W]] = 1'b1;
      if (backlog_nonempty[q]) node_empty[cfg_queue_node[q*NODE_W+:NODE_W]] = 1'b0;
    end
    can_pick = cfg_enable && (!arb_grant_valid || grant_ready) && (arb_outstanding < OUT_DEPTH) &&
        (|node_eligible);

    node_strict_any = 1'b0;
    node_strict_top = '0;
    node_positive_any = 1'b0;
    node_boost_any = 1'b0;
    for (int n = 0; n < NUM_NODES; n++) begin
      if (node_eligible[n] && cfg_node_strict[n]) begin
        node_strict_any = 1'b1;
        node_strict_top = NODE_W'(n);
      end
      if (node_eligible[n] && !cfg_node_strict[n]) begin
        if (node_deficit[n] > 0) node_positive_any = 1'b1;
        if (node_deficit[n] + node_quantum[n] > 0) node_boost_any = 1'b1;
      end
    end

    pick_index = integer'(arb_pick_queue);
    picked_node = cfg_queue_node[arb_pick_queue*NODE_W+:NODE_W];
    queue_strict_any = 1'b0;
    queue_strict_top = '0;
    queue_positive_any = 1'b0;
    queue_boost_any = 1'b0;
    for (int q = 0; q < NUM_PRIOS; q++) begin
      chosen_eligible[q] = queue_eligible[q] && (cfg_queue_node[q*NODE_W+:NODE_W] == picked_node);
      if (chosen_eligible[q] && cfg_queue_strict[q]) begin
        queue_strict_any = 1'b1;
        queue_strict_top = QUEUE_W'(q);
      end
      if (chosen_eligible[q] && !cfg_queue_strict[q]) begin
        if (queue_deficit[q] > 0) queue_positive_any = 1'b1;
        if (queue_deficit[q] + queue_quantum[q] > 0) queue_boost_any = 1'b1;
      end
    end

    node_refill  = arb_pick_valid && !node_strict_any && !node_positive_any;
    queue_refill = arb_pick_valid && !queue_strict_any && !queue_positive_any;
  end

  // expected next deficits
  function automatic integer deficit_after(integer deficit, integer gain, integer charge,
                                           logic empty);
    integer sum;
    sum = deficit + gain - charge;
    if (sum < DEFICIT_LOW) sum = DEFICIT_LOW;
    if (empty && sum > 0) sum = 0;
    return sum;
  endfunction

  logic [NUM_PRIOS-1:0] queue_next_ok;
  logic [NUM_PRIOS-1:0] queue_idle;
  logic [NUM_NODES-1:0] node_next_ok;
  logic [NUM_NODES-1:0] node_idle;

  always_comb begin
    integer gain;
    integer charge;
    integer expect_next;
    logic [NODE_W-1:0] charge_node;
    charge_node = cfg_queue_node[arb_charge_queue*NODE_W+:NODE_W];
    for (int q = 0; q < NUM_PRIOS; q++) begin
      gain = (queue_refill && chosen_eligible[q]) ? queue_quantum[q] : 0;
      charge = (arb_charge_valid && arb_charge_queue == QUEUE_W'(q)) ? integer'(rpt_len) : 0;
      expect_next = cfg_queue_strict[q] ? queue_deficit[q] :
          deficit_after(queue_deficit[q], gain, charge, !backlog_nonempty[q]);
      queue_next_ok[q] = arb_queue_update[q] ?
          (integer'($signed(arb_queue_deficit_next[q*DEFICIT_W+:DEFICIT_W])) == expect_next) :
          (queue_deficit[q] == expect_next);
      queue_idle[q] = (gain == 0) && (charge == 0) && !(!backlog_nonempty[q] && queue_deficit[q] > 0);
    end
    for (int n = 0; n < NUM_NODES; n++) begin
      gain = (node_refill && node_eligible[n]) ? node_quantum[n] : 0;
      charge = (arb_charge_valid && charge_node == NODE_W'(n)) ? integer'(rpt_len) : 0;
      expect_next = cfg_node_strict[n] ? node_deficit[n] :
          deficit_after(node_deficit[n], gain, charge, node_empty[n]);
      node_next_ok[n] = arb_node_update[n] ?
          (integer'($signed(arb_node_deficit_next[n*DEFICIT_W+:DEFICIT_W])) == expect_next) :
          (node_deficit[n] == expect_next);
      node_idle[n] = (gain == 0) && (charge == 0) && !(node_empty[n] && node_deficit[n] > 0);
    end
  end

  // pick valid and eligibility
  a_pick_when_able :
  assert property (@(posedge clk) disable iff (!checking) arb_pick_valid == can_pick)
  else
    $error("bv_sched_arb: pick valid %0d where the port can pick is %0d", arb_pick_valid, can_pick);

  a_pick_eligible :
  assert property (@(posedge clk) disable iff (!checking)
      arb_pick_valid |-> (pick_index < NUM_PRIOS) && queue_eligible[pick_index])
  else $error("bv_sched_arb: pick of queue %0d, which is not eligible", arb_pick_queue);

  // strict picks
  a_node_strict :
  assert property (@(posedge clk) disable iff (!checking)
      arb_pick_valid && node_strict_any |-> picked_node == node_strict_top)
  else $error("bv_sched_arb: strict node %0d passed over", node_strict_top);

  a_queue_strict :
  assert property (@(posedge clk) disable iff (!checking)
      arb_pick_valid && queue_strict_any |-> arb_pick_queue == queue_strict_top)
  else $error("bv_sched_arb: strict queue %0d passed over", queue_strict_top);

  // dwrr picks
  a_node_positive :
  assert property (@(posedge clk) disable iff (!checking)
      arb_pick_valid && !node_strict_any && node_positive_any |-> node_deficit[picked_node] > 0)
  else $error("bv_sched_arb: node %0d picked without deficit", picked_node);

  a_node_refill :
  assert property (@(posedge clk) disable iff (!checking)
      node_refill && node_boost_any |-> node_deficit[picked_node] + node_quantum[picked_node] > 0)
  else $error("bv_sched_arb: refill picked node %0d, which stays at or below zero", picked_node);

  a_queue_positive :
  assert property (@(posedge clk) disable iff (!checking)
      arb_pick_valid && !queue_strict_any && queue_positive_any |-> queue_deficit[pick_index] > 0)
  else $error("bv_sched_arb: queue %0d picked without deficit", arb_pick_queue);

  a_queue_refill :
  assert property (@(posedge clk) disable iff (!checking)
      queue_refill && queue_boost_any |->
      queue_deficit[pick_index] + queue_quantum[pick_index] > 0)
  else
    $error("bv_sched_arb: refill picked queue %0d, which stays at or below zero", arb_pick_queue);

  // outstanding list
  a_outstanding_range :
  assert property (@(posedge clk) disable iff (!checking) arb_outstanding <= OUT_DEPTH)
  else $error("bv_sched_arb: %0d grants outstanding", arb_outstanding);

  a_no_pick_when_full :
  assert property (@(posedge clk) disable iff (!checking)
      arb_outstanding == OUT_DEPTH |-> !arb_pick_valid)
  else $error("bv_sched_arb: pick with the outstanding list full");

  a_report_outcome :
  assert property (@(posedge clk) disable iff (!checking)
      (arb_err_rpt_empty == (rpt_valid && arb_outstanding == 0)) &&
      (arb_err_rpt_zero == (rpt_valid && arb_outstanding != 0 && rpt_len == 0)) &&
      (arb_charge_valid == (rpt_valid && arb_outstanding != 0 && rpt_len != 0)) &&
      (!arb_charge_valid || arb_charge_len == rpt_len))
  else $error("bv_sched_arb: report outcome does not match the outstanding count");

  // grant held until taken
  reg held;
  reg [QUEUE_W-1:0] held_queue;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= 1'b0;
      held_queue <= '0;
    end else begin
      held <= arb_grant_valid && !grant_ready;
      held_queue <= arb_grant_queue;
    end
  end

  a_grant_holds :
  assert property (@(posedge clk) disable iff (!checking)
      held |-> arb_grant_valid && (arb_grant_queue == held_queue))
  else $error("bv_sched_arb: grant changed while presented and not taken");

  // deficit updates
  a_queue_deficit_next :
  assert property (@(posedge clk) disable iff (!checking) &queue_next_ok)
  else $error("bv_sched_arb: queue deficit update wrong, members ok %b", queue_next_ok);

  a_node_deficit_next :
  assert property (@(posedge clk) disable iff (!checking) &node_next_ok)
  else $error("bv_sched_arb: node deficit update wrong, members ok %b", node_next_ok);

  a_queue_idle_hold :
  assert property (@(posedge clk) disable iff (!checking) (arb_queue_update & queue_idle) == '0)
  else $error("bv_sched_arb: idle queue deficit enabled, %b", arb_queue_update & queue_idle);

  a_node_idle_hold :
  assert property (@(posedge clk) disable iff (!checking) (arb_node_update & node_idle) == '0)
  else $error("bv_sched_arb: idle node deficit enabled, %b", arb_node_update & node_idle);

endmodule

bind bv_sched_arb bv_sched_arb_checker #(
    .NUM_PRIOS(NUM_PRIOS)
) u_bv_sched_arb_checker (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_enable(cfg_enable),
    .cfg_node_strict(cfg_node_strict),
    .cfg_node_quantum(cfg_node_quantum),
    .cfg_queue_strict(cfg_queue_strict),
    .cfg_queue_node(cfg_queue_node),
    .cfg_queue_quantum(cfg_queue_quantum),
    .backlog_nonempty(backlog_nonempty),
    .pause_paused(pause_paused),
    .shaper_conform(shaper_conform),
    .arb_grant_valid(arb_grant_valid),
    .grant_ready(grant_ready),
    .arb_grant_queue(arb_grant_queue),
    .rpt_valid(rpt_valid),
    .rpt_len(rpt_len),
    .arb_pick_valid(arb_pick_valid),
    .arb_pick_queue(arb_pick_queue),
    .arb_charge_valid(arb_charge_valid),
    .arb_charge_queue(arb_charge_queue),
    .arb_charge_len(arb_charge_len),
    .arb_queue_deficit(arb_queue_deficit),
    .arb_node_deficit(arb_node_deficit),
    .arb_outstanding(arb_outstanding),
    .arb_err_rpt_empty(arb_err_rpt_empty),
    .arb_err_rpt_zero(arb_err_rpt_zero),
    .arb_queue_update(arb_queue_update),
    .arb_queue_deficit_next(arb_queue_deficit_next),
    .arb_node_update(arb_node_update),
    .arb_node_deficit_next(arb_node_deficit_next)
);
