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
    arb_node_deficit_next,
    list_head_valid,
    list_store_count
);

  parameter NUM_PRIOS = 8;

  `include "bv_sched_defs.vh"

  localparam STORE_COUNT_W = $clog2(OUT_DEPTH);
  localparam integer DEFICIT_LOW = -(1 << (DEFICIT_W - 1));
  localparam integer QUANTUM_TOP = (1 << QUANTUM_W) - 1;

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
  input list_head_valid;
  input [STORE_COUNT_W-1:0] list_store_count;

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
  logic queue_dwrr_any;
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
    queue_dwrr_any = 1'b0;
    queue_positive_any = 1'b0;
    queue_boost_any = 1'b0;
    for (int q = 0; q < NUM_PRIOS; q++) begin
      chosen_eligible[q] = queue_eligible[q] && (cfg_queue_node[q*NODE_W+:NODE_W] == picked_node);
      if (chosen_eligible[q] && cfg_queue_strict[q]) begin
        queue_strict_any = 1'b1;
        queue_strict_top = QUEUE_W'(q);
      end
      if (chosen_eligible[q] && !cfg_queue_strict[q]) begin
        queue_dwrr_any = 1'b1;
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

  // twins of the formal proof
  // level rule of the specification
  function automatic integer highest(logic [7:0] set, integer size);
    integer top;
    top = 0;
    for (int i = 0; i < size; i++) begin
      if (set[i]) top = i;
    end
    return top;
  endfunction

  function automatic integer first_after(logic [7:0] set, integer ptr, integer size);
    for (int k = 1; k <= size; k++) begin
      if (set[(ptr+k)%size]) return (ptr + k) % size;
    end
    return ptr;
  endfunction

  function automatic integer level_pick(logic [7:0] eligible, logic [7:0] strict,
                                        logic [7:0] positive, logic [7:0] boost, integer ptr,
                                        integer size);
    logic [7:0] dwrr;
    dwrr = eligible & ~strict;
    if (|(eligible & strict)) return highest(eligible & strict, size);
    if (|(dwrr & positive)) return first_after(dwrr & positive, ptr, size);
    if (|(dwrr & boost)) return first_after(dwrr & boost, ptr, size);
    return first_after(dwrr, ptr, size);
  endfunction

  // members and masks
  integer queue_node[NUM_PRIOS];
  logic [7:0] eligible_queues;
  logic [7:0] queue_positive;
  logic [7:0] queue_boost;
  logic [7:0] queue_strict;
  logic [7:0] eligible_nodes;
  logic [7:0] node_positive;
  logic [7:0] node_boost;
  logic [7:0] node_strict;

  always_comb begin
    eligible_queues = '0;
    queue_positive = '0;
    queue_boost = '0;
    queue_strict = '0;
    eligible_nodes = '0;
    node_positive = '0;
    node_boost = '0;
    node_strict = '0;
    for (int q = 0; q < NUM_PRIOS; q++) begin
      queue_node[q] = integer'(cfg_queue_node[q*NODE_W+:NODE_W]);
      eligible_queues[q] = backlog_nonempty[q] && !pause_paused[q] && shaper_conform[q];
      queue_positive[q] = queue_deficit[q] > 0;
      queue_boost[q] = queue_deficit[q] + queue_quantum[q] > 0;
      queue_strict[q] = cfg_queue_strict[q];
      if (eligible_queues[q]) eligible_nodes[queue_node[q]] = 1'b1;
    end
    for (int n = 0; n < NUM_NODES; n++) begin
      node_positive[n] = node_deficit[n] > 0;
      node_boost[n] = node_deficit[n] + node_quantum[n] > 0;
      node_strict[n] = cfg_node_strict[n];
    end
  end

  // pick of the specification, with its own pointers
  integer node_ptr;
  integer queue_ptr[NUM_NODES];
  logic pick_possible;
  integer spec_node;
  logic node_dwrr;
  logic spec_node_refill;
  logic [7:0] spec_members;
  integer spec_queue;
  logic queue_dwrr;
  logic spec_queue_refill;
  integer pick_node;
  logic [7:0] picked_members;

  always_comb begin
    pick_possible = cfg_enable && (!arb_grant_valid || grant_ready) &&
        (arb_outstanding < OUT_DEPTH) && (|eligible_queues);
    spec_node =
        level_pick(eligible_nodes, node_strict, node_positive, node_boost, node_ptr, NUM_NODES);
    node_dwrr = !(|(eligible_nodes & node_strict));
    spec_node_refill = node_dwrr && !(|(eligible_nodes & node_positive));

    spec_members = '0;
    for (int q = 0; q < NUM_PRIOS; q++) begin
      spec_members[q] = eligible_queues[q] && (queue_node[q] == spec_node);
    end
    spec_queue = level_pick(spec_members, queue_strict, queue_positive, queue_boost,
                            queue_ptr[spec_node], NUM_PRIOS);
    queue_dwrr = !(|(spec_members & queue_strict));
    spec_queue_refill = queue_dwrr && !(|(spec_members & queue_positive));

    pick_node = (pick_index < NUM_PRIOS) ? queue_node[pick_index] : 0;
    picked_members = '0;
    for (int q = 0; q < NUM_PRIOS; q++) begin
      picked_members[q] = eligible_queues[q] && (queue_node[q] == pick_node);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      node_ptr <= NUM_NODES - 1;
      for (int n = 0; n < NUM_NODES; n++) queue_ptr[n] <= NUM_PRIOS - 1;
    end else if (arb_pick_valid) begin
      if (node_dwrr) node_ptr <= spec_node;
      if (queue_dwrr) queue_ptr[spec_node] <= spec_queue;
    end
  end

  // outstanding grants of the specification, oldest first
  logic [QUEUE_W-1:0] list_queue[OUT_DEPTH];
  integer list_count;
  logic list_pop;

  assign list_pop = rpt_valid && (list_count != 0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_count <= 0;
    end else begin
      if (list_pop) begin
        for (int i = 0; i < OUT_DEPTH - 1; i++) list_queue[i] <= list_queue[i+1];
      end
      if (arb_pick_valid && list_count - list_pop < OUT_DEPTH) begin
        list_queue[list_count-list_pop] <= arb_pick_queue;
      end
      list_count <= list_count - integer'(list_pop) + integer'(arb_pick_valid);
    end
  end

  // floor of the update rule
  logic [NUM_PRIOS-1:0] queue_floor_ok;
  logic [NUM_NODES-1:0] node_floor_ok;

  always_comb begin
    integer sum;
    integer charge_index;
    integer charge_node;
    charge_index = integer'(arb_charge_queue);
    charge_node  = (charge_index < NUM_PRIOS) ? queue_node[charge_index] : -1;
    for (int q = 0; q < NUM_PRIOS; q++) begin
      sum = queue_deficit[q];
      if (arb_pick_valid && spec_queue_refill && spec_members[q]) sum += queue_quantum[q];
      if (arb_charge_valid && arb_charge_queue == QUEUE_W'(q)) sum -= integer'(rpt_len);
      queue_floor_ok[q] = cfg_queue_strict[q] || sum >= DEFICIT_LOW || (arb_queue_update[q] &&
          integer'($signed(arb_queue_deficit_next[q*DEFICIT_W+:DEFICIT_W])) == DEFICIT_LOW);
    end
    for (int n = 0; n < NUM_NODES; n++) begin
      sum = node_deficit[n];
      if (arb_pick_valid && spec_node_refill && eligible_nodes[n]) sum += node_quantum[n];
      if (arb_charge_valid && charge_node == n) sum -= integer'(rpt_len);
      node_floor_ok[n] = cfg_node_strict[n] || sum >= DEFICIT_LOW || (arb_node_update[n] &&
          integer'($signed(arb_node_deficit_next[n*DEFICIT_W+:DEFICIT_W])) == DEFICIT_LOW);
    end
  end

  logic deficits_in_range;

  always_comb begin
    deficits_in_range = 1'b1;
    for (int q = 0; q < NUM_PRIOS; q++) begin
      if (queue_deficit[q] > QUANTUM_TOP) deficits_in_range = 1'b0;
    end
    for (int n = 0; n < NUM_NODES; n++) begin
      if (node_deficit[n] > QUANTUM_TOP) deficits_in_range = 1'b0;
    end
  end

  // eligible pick of an enabled port, in the node picked first
  p_pick_enabled :
  assert property (@(posedge clk) disable iff (!checking)
      arb_pick_valid |-> cfg_enable && (!arb_grant_valid || grant_ready))
  else $error("bv_sched_arb: pick while disabled or with the grant held");

  p_pick_eligible :
  assert property (@(posedge clk) disable iff (!checking)
      arb_pick_valid |-> pick_index < NUM_PRIOS && eligible_queues[pick_index])
  else $error("bv_sched_arb: pick of queue %0d, which is not eligible", arb_pick_queue);

  p_pick_node :
  assert property (@(posedge clk) disable iff (!checking) arb_pick_valid |-> pick_node == spec_node)
  else
    $error("bv_sched_arb: queue %0d is not in node %0d, the node pick", arb_pick_queue, spec_node);

  // work conservation
  p_work_conserving :
  assert property (@(posedge clk) disable iff (!checking) pick_possible |-> arb_pick_valid)
  else $error("bv_sched_arb: no pick although the port can pick");

  // strict order
  p_node_strict_order :
  assert property (@(posedge clk) disable iff (!checking)
      arb_pick_valid && (|(eligible_nodes & node_strict)) |->
      pick_node == highest(
      eligible_nodes & node_strict, NUM_NODES
  ))
  else $error("bv_sched_arb: node %0d picked over a higher strict node", pick_node);

  p_queue_strict_order :
  assert property (@(posedge clk) disable iff (!checking)
      arb_pick_valid && (|(picked_members & queue_strict)) |->
      pick_index == highest(
      picked_members & queue_strict, NUM_PRIOS
  ))
  else $error("bv_sched_arb: queue %0d picked over a higher strict queue", arb_pick_queue);

  // refill picks
  p_node_refill_boost :
  assert property (@(posedge clk) disable iff (!checking)
      arb_pick_valid && spec_node_refill && (|(eligible_nodes & ~node_strict & node_boost)) |->
      node_boost[pick_node])
  else $error("bv_sched_arb: refill picked node %0d, which stays at or below zero", pick_node);

  p_queue_refill_boost :
  assert property (@(posedge clk) disable iff (!checking)
      arb_pick_valid && !(|(picked_members & queue_strict)) && !(|(picked_members & queue_positive)) &&
      (|(picked_members & ~queue_strict & queue_boost)) |-> queue_boost[pick_index])
  else
    $error("bv_sched_arb: refill picked queue %0d, which stays at or below zero", arb_pick_queue);

  // the whole pick, pointers included
  p_pick_rule :
  assert property (@(posedge clk) disable iff (!checking) arb_pick_valid |-> pick_index == spec_queue)
  else
    $error(
        "bv_sched_arb: pick of queue %0d where the level rule gives %0d", arb_pick_queue, spec_queue
    );

  // outstanding list
  p_list_bound :
  assert property (@(posedge clk) disable iff (!checking)
      list_count <= OUT_DEPTH && !(arb_pick_valid && list_count == OUT_DEPTH))
  else $error("bv_sched_arb: pick into a full outstanding list");

  p_list_count :
  assert property (@(posedge clk) disable iff (!checking)
      integer'(arb_outstanding) == list_count &&
      integer'(list_store_count) + integer'(list_head_valid) == list_count)
  else
    $error(
        "bv_sched_arb: %0d grants outstanding, count %0d, list %0d + %0d",
        list_count,
        arb_outstanding,
        list_head_valid,
        list_store_count
    );

  p_report_outcome :
  assert property (@(posedge clk) disable iff (!checking)
      (arb_err_rpt_empty == (rpt_valid && list_count == 0)) &&
      (arb_err_rpt_zero == (list_pop && rpt_len == 0)) &&
      (arb_charge_valid == (list_pop && rpt_len != 0)))
  else $error("bv_sched_arb: report outcome wrong with %0d grants outstanding", list_count);

  p_charge_oldest :
  assert property (@(posedge clk) disable iff (!checking)
      arb_charge_valid |-> arb_charge_queue == list_queue[0])
  else
    $error(
        "bv_sched_arb: charge of queue %0d, the oldest grant is of queue %0d",
        arb_charge_queue,
        list_queue[0]
    );

  // deficit bounds
  p_deficit_top :
  assert property (@(posedge clk) disable iff (!checking) deficits_in_range)
  else $error("bv_sched_arb: a deficit above 1,048,575");

  p_deficit_floor :
  assert property (@(posedge clk) disable iff (!checking) (&queue_floor_ok) && (&node_floor_ok))
  else
    $error(
        "bv_sched_arb: deficit not held at the floor, queues %b nodes %b",
        queue_floor_ok,
        node_floor_ok
    );

  // cover points of the test plan
  logic list_filled;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_filled <= 1'b0;
    end else if (arb_outstanding == OUT_DEPTH) begin
      list_filled <= 1'b1;
    end
  end

  c_outstanding_full :
  cover property (@(posedge clk) disable iff (!rst_n) arb_outstanding == OUT_DEPTH);

  c_outstanding_drained :
  cover property (@(posedge clk) disable iff (!rst_n) list_filled && arb_outstanding == 0);

  c_refill_node :
  cover property (@(posedge clk) disable iff (!rst_n) node_refill && node_boost_any);

  c_refill_queue :
  cover property (@(posedge clk) disable iff (!rst_n) queue_refill && queue_boost_any);

  c_fallback_node :
  cover property (@(posedge clk) disable iff (!rst_n) node_refill && !node_boost_any);

  c_fallback_queue :
  cover property (@(posedge clk) disable iff (!rst_n) queue_refill && !queue_boost_any);

  c_rpt_zero :
  cover property (@(posedge clk) disable iff (!rst_n) rpt_valid && arb_outstanding != 0 && rpt_len == 0);

  c_rpt_empty :
  cover property (@(posedge clk) disable iff (!rst_n) rpt_valid && arb_outstanding == 0);

  c_strict_beside_dwrr :
  cover property (@(posedge clk) disable iff (!rst_n) arb_pick_valid && queue_strict_any && queue_dwrr_any);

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
    .arb_node_deficit_next(arb_node_deficit_next),
    .list_head_valid(u_list.head_valid),
    .list_store_count(u_list.store_count)
);
