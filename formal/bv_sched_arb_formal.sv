module bv_sched_arb_formal (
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
    grant_ready,
    rpt_valid,
    rpt_len,
    track
);

  localparam NUM_PRIOS = 4;

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_sched_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // property group checked by this task, the helpers are checked by every task
  parameter CHECK = 0;
  localparam C_PICK = 0;
  localparam C_LIST = 1;
  localparam C_DEFICIT = 2;
  localparam C_COVER = 3;

  // both levels have four members at this size
  localparam LEVEL_N = 4;
  localparam STORE_DEPTH = OUT_DEPTH - 1;
  localparam STORE_PTR_W = $clog2(STORE_DEPTH);
  localparam STORE_COUNT_W = $clog2(STORE_DEPTH + 1);
  localparam WIDE_W = DEFICIT_W + 2;
  localparam signed [WIDE_W-1:0] DEFICIT_FLOOR = -(2 ** (DEFICIT_W - 1));
  localparam signed [WIDE_W-1:0] QUANTUM_TOP = 2 ** QUANTUM_W - 1;
  localparam [OUT_CNT_W-1:0] LIST_FULL = OUT_DEPTH;

  input wire clk;
  input wire rst_n;
  input wire cfg_enable;
  input wire [NUM_NODES-1:0] cfg_node_strict;
  input wire [NUM_NODES*QUANTUM_W-1:0] cfg_node_quantum;
  input wire [NUM_PRIOS-1:0] cfg_queue_strict;
  input wire [NUM_PRIOS*NODE_W-1:0] cfg_queue_node;
  input wire [NUM_PRIOS*QUANTUM_W-1:0] cfg_queue_quantum;
  input wire [NUM_PRIOS-1:0] backlog_nonempty;
  input wire [NUM_PRIOS-1:0] pause_paused;
  input wire [NUM_PRIOS-1:0] shaper_conform;
  input wire grant_ready;
  input wire rpt_valid;
  input wire [LEN_W-1:0] rpt_len;
  // free choice of the grant to follow, so every grant is covered
  input wire track;

  wire arb_grant_valid;
  wire [QUEUE_W-1:0] arb_grant_queue;
  wire arb_pick_valid;
  wire [QUEUE_W-1:0] arb_pick_queue;
  wire arb_charge_valid;
  wire [QUEUE_W-1:0] arb_charge_queue;
  wire [LEN_W-1:0] arb_charge_len;
  wire [NUM_PRIOS*DEFICIT_W-1:0] arb_queue_deficit;
  wire [NUM_NODES*DEFICIT_W-1:0] arb_node_deficit;
  wire [OUT_CNT_W-1:0] arb_outstanding;
  wire arb_err_rpt_empty;
  wire arb_err_rpt_zero;

  bv_sched_arb #(
      .NUM_PRIOS(NUM_PRIOS)
  ) u_arb (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_enable       (cfg_enable),
      .cfg_node_strict  (cfg_node_strict),
      .cfg_node_quantum (cfg_node_quantum),
      .cfg_queue_strict (cfg_queue_strict),
      .cfg_queue_node   (cfg_queue_node),
      .cfg_queue_quantum(cfg_queue_quantum),
      .backlog_nonempty (backlog_nonempty),
      .pause_paused     (pause_paused),
      .shaper_conform   (shaper_conform),
      .arb_grant_valid  (arb_grant_valid),
      .grant_ready      (grant_ready),
      .arb_grant_queue  (arb_grant_queue),
      .rpt_valid        (rpt_valid),
      .rpt_len          (rpt_len),
      .arb_pick_valid   (arb_pick_valid),
      .arb_pick_queue   (arb_pick_queue),
      .arb_charge_valid (arb_charge_valid),
      .arb_charge_queue (arb_charge_queue),
      .arb_charge_len   (arb_charge_len),
      .arb_queue_deficit(arb_queue_deficit),
      .arb_node_deficit (arb_node_deficit),
      .arb_outstanding  (arb_outstanding),
      .arb_err_rpt_empty(arb_err_rpt_empty),
      .arb_err_rpt_zero (arb_err_rpt_zero)
  );

  // reset in the first cycle only
  reg started = 1'b0;
  reg running = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
    running <= started;
  end

  always @(*) begin
    assume (rst_n == started);
  end

  // quanta in range, and locked fields written only while the port was disabled in the
  // cycle before the edge, as the register block guarantees
  reg cfg_enable_q;
  reg [NUM_NODES-1:0] cfg_node_strict_q;
  reg [NUM_PRIOS-1:0] cfg_queue_strict_q;
  reg [NUM_PRIOS*NODE_W-1:0] cfg_queue_node_q;

  always @(posedge clk) begin
    cfg_enable_q <= cfg_enable;
    cfg_node_strict_q <= cfg_node_strict;
    cfg_queue_strict_q <= cfg_queue_strict;
    cfg_queue_node_q <= cfg_queue_node;
  end

  always @(*) begin
    for (int n = 0; n < NUM_NODES; n++) begin
      assume (cfg_node_quantum[n*QUANTUM_W+:QUANTUM_W] >= QUANTUM_MIN);
    end
    for (int q = 0; q < NUM_PRIOS; q++) begin
      assume (cfg_queue_quantum[q*QUANTUM_W+:QUANTUM_W] >= QUANTUM_MIN);
    end
    if (started && cfg_enable_q) begin
      assume (cfg_node_strict == cfg_node_strict_q);
      assume (cfg_queue_strict == cfg_queue_strict_q);
      assume (cfg_queue_node == cfg_queue_node_q);
    end
  end

  // level rule of the specification over four members
  function automatic [1:0] highest;
    input [LEVEL_N-1:0] set;
    begin
      highest = 2'd0;
      for (int i = 0; i < LEVEL_N; i++) begin
        if (set[i]) highest = i[1:0];
      end
    end
  endfunction

  function automatic [1:0] first_after;
    input [LEVEL_N-1:0] set;
    input [1:0] ptr;
    reg found;
    reg [1:0] index;
    begin
      first_after = ptr;
      found = 1'b0;
      for (int k = 1; k <= LEVEL_N; k++) begin
        index = ptr + k[1:0];
        if (!found && set[index]) begin
          first_after = index;
          found = 1'b1;
        end
      end
    end
  endfunction

  function automatic [1:0] level_pick;
    input [LEVEL_N-1:0] eligible;
    input [LEVEL_N-1:0] strict;
    input [LEVEL_N-1:0] positive;
    input [LEVEL_N-1:0] boost;
    input [1:0] ptr;
    reg [LEVEL_N-1:0] dwrr;
    begin
      dwrr = eligible & ~strict;
      if (|(eligible & strict)) level_pick = highest(eligible & strict);
      else if (|(dwrr & positive)) level_pick = first_after(dwrr & positive, ptr);
      else if (|(dwrr & boost)) level_pick = first_after(dwrr & boost, ptr);
      else level_pick = first_after(dwrr, ptr);
    end
  endfunction

  function automatic signed [WIDE_W-1:0] wide_deficit;
    input [DEFICIT_W-1:0] value;
    begin
      wide_deficit = {{(WIDE_W - DEFICIT_W) {value[DEFICIT_W-1]}}, value};
    end
  endfunction

  function automatic signed [WIDE_W-1:0] wide_unsigned;
    input [QUANTUM_W-1:0] value;
    begin
      wide_unsigned = {{(WIDE_W - QUANTUM_W) {1'b0}}, value};
    end
  endfunction

  // deficit update of the specification, floor then clear when empty
  function automatic signed [WIDE_W-1:0] deficit_after;
    input signed [WIDE_W-1:0] deficit;
    input signed [WIDE_W-1:0] gain;
    input signed [WIDE_W-1:0] charge;
    input empty;
    reg signed [WIDE_W-1:0] sum;
    begin
      sum = deficit + gain - charge;
      if (sum < DEFICIT_FLOOR) sum = DEFICIT_FLOOR;
      if (empty && sum > 0) sum = '0;
      deficit_after = sum;
    end
  endfunction

  // members, deficits and masks
  reg signed [WIDE_W-1:0] queue_deficit[NUM_PRIOS];
  reg signed [WIDE_W-1:0] queue_quantum[NUM_PRIOS];
  reg signed [WIDE_W-1:0] node_deficit[NUM_NODES];
  reg signed [WIDE_W-1:0] node_quantum[NUM_NODES];
  reg [NODE_W-1:0] queue_node[NUM_PRIOS];
  reg [NUM_PRIOS-1:0] queue_eligible;
  reg [NUM_PRIOS-1:0] queue_positive;
  reg [NUM_PRIOS-1:0] queue_boost;
  reg [NUM_NODES-1:0] node_eligible;
  reg [NUM_NODES-1:0] node_occupied;
  reg [NUM_NODES-1:0] node_positive;
  reg [NUM_NODES-1:0] node_boost;

  always @(*) begin
    queue_eligible = backlog_nonempty & ~pause_paused & shaper_conform;
    node_eligible  = '0;
    node_occupied  = '0;
    for (int q = 0; q < NUM_PRIOS; q++) begin
      queue_deficit[q] = wide_deficit(arb_queue_deficit[q*DEFICIT_W+:DEFICIT_W]);
      queue_quantum[q] = wide_unsigned(cfg_queue_quantum[q*QUANTUM_W+:QUANTUM_W]);
      queue_node[q] = cfg_queue_node[q*NODE_W+:NODE_W];
      queue_positive[q] = queue_deficit[q] > 0;
      queue_boost[q] = queue_deficit[q] + queue_quantum[q] > 0;
      for (int n = 0; n < NUM_NODES; n++) begin
        if (queue_node[q] == n[NODE_W-1:0]) begin
          node_eligible[n] = node_eligible[n] || queue_eligible[q];
          node_occupied[n] = node_occupied[n] || backlog_nonempty[q];
        end
      end
    end
    for (int n = 0; n < NUM_NODES; n++) begin
      node_deficit[n] = wide_deficit(arb_node_deficit[n*DEFICIT_W+:DEFICIT_W]);
      node_quantum[n] = wide_unsigned(cfg_node_quantum[n*QUANTUM_W+:QUANTUM_W]);
      node_positive[n] = node_deficit[n] > 0;
      node_boost[n] = node_deficit[n] + node_quantum[n] > 0;
    end
  end

  // pick of the specification, with its own pointers
  reg [1:0] node_ptr;
  reg [NUM_NODES*2-1:0] queue_ptr;
  reg can_pick;
  reg [1:0] spec_node;
  reg node_dwrr;
  reg node_refill;
  reg [NUM_PRIOS-1:0] spec_members;
  reg [1:0] spec_queue;
  reg queue_dwrr;
  reg queue_refill;

  always @(*) begin
    can_pick = cfg_enable && (!arb_grant_valid || grant_ready) && (arb_outstanding < LIST_FULL) &&
        (|queue_eligible);

    spec_node = level_pick(node_eligible, cfg_node_strict, node_positive, node_boost, node_ptr);
    node_dwrr = !(|(node_eligible & cfg_node_strict));
    node_refill = node_dwrr && !(|(node_eligible & node_positive));

    for (int q = 0; q < NUM_PRIOS; q++) begin
      spec_members[q] = queue_eligible[q] && (queue_node[q] == spec_node);
    end
    spec_queue = level_pick(spec_members, cfg_queue_strict, queue_positive, queue_boost,
                            queue_ptr[spec_node*2+:2]);
    queue_dwrr = !(|(spec_members & cfg_queue_strict));
    queue_refill = queue_dwrr && !(|(spec_members & queue_positive));
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      node_ptr  <= 2'd3;
      queue_ptr <= {NUM_NODES{2'd3}};
    end else if (arb_pick_valid) begin
      if (node_dwrr) node_ptr <= spec_node;
      if (queue_dwrr) queue_ptr[spec_node*2+:2] <= spec_queue;
    end
  end

  // members of the node that holds the picked queue
  reg [1:0] picked_node;
  reg [NUM_PRIOS-1:0] picked_members;

  always @(*) begin
    picked_node = '0;
    for (int q = 0; q < NUM_PRIOS; q++) begin
      if (arb_pick_queue == q[QUEUE_W-1:0]) picked_node = queue_node[q];
    end
    for (int q = 0; q < NUM_PRIOS; q++) begin
      picked_members[q] = queue_eligible[q] && (queue_node[q] == picked_node);
    end
  end

  // outstanding grants of the specification, with one of them followed through the list
  reg [OUT_CNT_W-1:0] list_count;
  wire list_pop = rpt_valid && (list_count != 0);
  wire [OUT_CNT_W-1:0] list_keep = list_count - {{(OUT_CNT_W - 1) {1'b0}}, list_pop};
  wire charge = list_pop && (rpt_len != 0);

  always @(posedge clk) begin
    if (!rst_n) begin
      list_count <= '0;
    end else begin
      list_count <= list_keep + {{(OUT_CNT_W - 1) {1'b0}}, arb_pick_valid};
    end
  end

  reg tracking;
  reg [QUEUE_W-1:0] tracked_queue;
  reg [OUT_CNT_W-1:0] tracked_ahead;
  wire tracked_head = tracking && (tracked_ahead == 0);

  always @(posedge clk) begin
    if (!rst_n) begin
      tracking <= 1'b0;
    end else if (!tracking && track && arb_pick_valid) begin
      tracking <= 1'b1;
      tracked_queue <= arb_pick_queue;
      tracked_ahead <= list_keep;
    end else if (tracking && list_pop) begin
      tracking <= !tracked_head;
      tracked_ahead <= tracked_ahead - 1'b1;
    end
  end

  // the list flops
  wire [STORE_DEPTH*QUEUE_W-1:0] store_data;

  genvar s;
  generate
    for (s = 0; s < STORE_DEPTH; s = s + 1) begin : g_store
      assign store_data[s*QUEUE_W+:QUEUE_W] = u_arb.u_list.g_slot[s].data;
    end
  endgenerate

  wire head_valid = u_arb.u_list.head_valid;
  wire [QUEUE_W-1:0] head_data = u_arb.u_list.head_data;
  wire [STORE_PTR_W-1:0] rd_ptr = u_arb.u_list.rd_ptr;
  wire [STORE_PTR_W-1:0] wr_ptr = u_arb.u_list.wr_ptr;
  wire [STORE_COUNT_W-1:0] store_count = u_arb.u_list.store_count;

  // slot of the store that holds entry offset behind the head
  function automatic [STORE_PTR_W-1:0] store_slot;
    input [STORE_PTR_W-1:0] base;
    input [OUT_CNT_W-1:0] offset;
    reg [OUT_CNT_W:0] sum;
    begin
      sum = base + offset;
      if (sum >= STORE_DEPTH) sum = sum - STORE_DEPTH;
      store_slot = sum[STORE_PTR_W-1:0];
    end
  endfunction

  function automatic [QUEUE_W-1:0] store_entry;
    input [STORE_DEPTH*QUEUE_W-1:0] data;
    input [STORE_PTR_W-1:0] slot;
    begin
      store_entry = '0;
      for (int i = 0; i < STORE_DEPTH; i++) begin
        if (slot == i[STORE_PTR_W-1:0]) store_entry = data[i*QUEUE_W+:QUEUE_W];
      end
    end
  endfunction

  // offset of a slot behind the read pointer
  function automatic [STORE_PTR_W-1:0] store_offset;
    input [STORE_PTR_W-1:0] slot;
    input [STORE_PTR_W-1:0] base;
    begin
      store_offset = (slot >= base) ? slot - base : slot + STORE_DEPTH - base;
    end
  endfunction

  // next deficits of the specification, compared one cycle later, with the charge of the
  // report taken from the unit's charge outputs that the list task checks
  reg [1:0] charge_node;

  always @(*) begin
    charge_node = '0;
    for (int q = 0; q < NUM_PRIOS; q++) begin
      if (arb_charge_queue == q[QUEUE_W-1:0]) charge_node = queue_node[q];
    end
  end

  reg signed [WIDE_W-1:0] report_len;
  reg signed [WIDE_W-1:0] queue_gain[NUM_PRIOS];
  reg signed [WIDE_W-1:0] queue_charge[NUM_PRIOS];
  reg signed [WIDE_W-1:0] node_gain[NUM_NODES];
  reg signed [WIDE_W-1:0] node_charge[NUM_NODES];

  always @(*) begin
    report_len = {{(WIDE_W - LEN_W) {1'b0}}, rpt_len};
    for (int q = 0; q < NUM_PRIOS; q++) begin
      queue_gain[q]   = (arb_pick_valid && queue_refill && spec_members[q]) ? queue_quantum[q] : '0;
      queue_charge[q] = (arb_charge_valid && arb_charge_queue == q[QUEUE_W-1:0]) ? report_len : '0;
    end
    for (int n = 0; n < NUM_NODES; n++) begin
      node_gain[n]   = (arb_pick_valid && node_refill && node_eligible[n]) ? node_quantum[n] : '0;
      node_charge[n] = (arb_charge_valid && charge_node == n[1:0]) ? report_len : '0;
    end
  end

  reg signed [WIDE_W-1:0] queue_expect[NUM_PRIOS];
  reg signed [WIDE_W-1:0] node_expect [NUM_NODES];

  always @(posedge clk) begin
    for (int q = 0; q < NUM_PRIOS; q++) begin
      if (cfg_queue_strict[q]) begin
        queue_expect[q] <= queue_deficit[q];
      end else begin
        queue_expect[q] <=
            deficit_after(queue_deficit[q], queue_gain[q], queue_charge[q], !backlog_nonempty[q]);
      end
    end
    for (int n = 0; n < NUM_NODES; n++) begin
      if (cfg_node_strict[n]) begin
        node_expect[n] <= node_deficit[n];
      end else begin
        node_expect[n] <=
            deficit_after(node_deficit[n], node_gain[n], node_charge[n], !node_occupied[n]);
      end
    end
  end

  always @(*) begin
    if (started) begin

      // helpers: pointers of the model against the flops
      if (CHECK == C_PICK || CHECK == C_DEFICIT) begin
        assert (node_ptr == u_arb.arb_node_ptr_q);
        assert (queue_ptr[1:0] == u_arb.g_node[0].queue_ptr);
        assert (queue_ptr[3:2] == u_arb.g_node[1].queue_ptr);
        assert (queue_ptr[5:4] == u_arb.g_node[2].queue_ptr);
        assert (queue_ptr[7:6] == u_arb.g_node[3].queue_ptr);
      end

      // the count is the number of grants outstanding and the list holds exactly them, as
      // queues of the port between its pointers
      if (CHECK == C_LIST || CHECK == C_DEFICIT) begin
        assert (list_count <= LIST_FULL);
        assert (arb_outstanding == list_count);
        assert (store_count + head_valid == list_count);
        assert (rd_ptr < STORE_DEPTH && wr_ptr < STORE_DEPTH);
        assert (wr_ptr == store_slot(rd_ptr, store_count));
        assert (head_valid || store_count == 0);
        assert (!head_valid || head_data < NUM_PRIOS);
        for (int i = 0; i < STORE_DEPTH; i++) begin
          assert (store_offset(i[STORE_PTR_W-1:0], rd_ptr) >= store_count ||
                  store_data[i*QUEUE_W+:QUEUE_W] < NUM_PRIOS);
        end
      end

      if (CHECK == C_PICK) begin
        // a pick names an eligible queue of an enabled port, in the node picked first
        assert (!arb_pick_valid || cfg_enable);
        assert (!arb_pick_valid || (arb_pick_queue < NUM_PRIOS && queue_eligible[arb_pick_queue]));
        assert (!arb_pick_valid || picked_node == spec_node);

        // work conservation, and no pick while the grant register is held
        assert (!can_pick || arb_pick_valid);
        assert (!arb_pick_valid || (!arb_grant_valid || grant_ready));

        // strict order at both levels
        assert (!(arb_pick_valid && (|(node_eligible & cfg_node_strict))) || picked_node == highest(
            node_eligible & cfg_node_strict
        ));
        assert (!(arb_pick_valid && (|(picked_members & cfg_queue_strict))) ||
                arb_pick_queue == highest(
            picked_members & cfg_queue_strict
        ));

        // a refill pick goes to a member that its quantum lifts above zero if there is one
        assert (!(arb_pick_valid && node_refill && (|(node_eligible & ~cfg_node_strict & node_boost)))
                || node_boost[picked_node]);
        assert (!(arb_pick_valid && !(|(picked_members & cfg_queue_strict)) &&
                  !(|(picked_members & queue_positive)) &&
                  (|(picked_members & ~cfg_queue_strict & queue_boost))) ||
                queue_boost[arb_pick_queue[1:0]]);

        // the whole pick, pointers included
        assert (!arb_pick_valid || arb_pick_queue == spec_queue);
      end

      if (CHECK == C_LIST) begin
        // no pick into a full list
        assert (!(arb_pick_valid && list_count == LIST_FULL));

        // report outcome
        assert (arb_err_rpt_empty == (rpt_valid && list_count == 0));
        assert (arb_err_rpt_zero == (list_pop && rpt_len == 0));
        assert (arb_charge_valid == charge);

        // the followed grant is charged when it is the oldest
        assert (!tracking || tracked_ahead < list_count);
        assert (!(tracked_head && charge) || arb_charge_queue == tracked_queue);

        // helper: where the followed grant sits in the list
        assert (!tracked_head || head_data == tracked_queue);
        assert (!tracking || tracked_ahead == 0 || store_entry(
            store_data, store_slot(rd_ptr, tracked_ahead - 1'b1)
        ) == tracked_queue);
      end

      if (CHECK == C_DEFICIT) begin
        // the upper bound, and the update rule with its floor
        for (int q = 0; q < NUM_PRIOS; q++) begin
          assert (queue_deficit[q] <= QUANTUM_TOP);
          assert (!running || queue_deficit[q] == queue_expect[q]);
        end
        for (int n = 0; n < NUM_NODES; n++) begin
          assert (node_deficit[n] <= QUANTUM_TOP);
          assert (!running || node_deficit[n] == node_expect[n]);
        end
      end

      // the assumptions leave room for every case above
      if (CHECK == C_COVER) begin
        cover (arb_pick_valid && node_refill && queue_refill && queue_deficit[spec_queue] < 0);
        cover (arb_pick_valid && node_dwrr && !node_refill && queue_dwrr && !queue_refill);
        cover (arb_pick_valid && !node_dwrr && !queue_dwrr);
        cover (list_count == LIST_FULL && cfg_enable && (|queue_eligible));
        cover (tracked_head && charge && list_count == 3);
        cover (queue_deficit[0] == QUANTUM_TOP && node_deficit[1] == QUANTUM_TOP);
        cover (running && cfg_enable && cfg_queue_node != cfg_queue_node_q);
      end
    end
  end

endmodule
