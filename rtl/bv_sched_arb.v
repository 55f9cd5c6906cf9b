module bv_sched_arb #(
    parameter NUM_PRIOS = 8
) (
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
    arb_err_rpt_zero
);

  `include "bv_sched_defs.vh"

  localparam QUEUE_PTR_W = (NUM_PRIOS > 1) ? $clog2(NUM_PRIOS) : 1;
  localparam NODE_PTR_W = $clog2(NUM_NODES);
  localparam [31:0] QUEUE_LAST_VALUE = NUM_PRIOS - 1;
  localparam [QUEUE_PTR_W-1:0] QUEUE_PTR_RESET = QUEUE_LAST_VALUE[QUEUE_PTR_W-1:0];
  localparam [NODE_PTR_W-1:0] NODE_PTR_RESET = {NODE_PTR_W{1'b1}};
  localparam [31:0] OUT_DEPTH_VALUE = OUT_DEPTH;
  localparam [OUT_CNT_W-1:0] OUT_FULL = OUT_DEPTH_VALUE[OUT_CNT_W-1:0];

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
  output arb_grant_valid;
  input grant_ready;
  output [QUEUE_W-1:0] arb_grant_queue;
  input rpt_valid;
  input [LEN_W-1:0] rpt_len;
  output arb_pick_valid;
  output [QUEUE_W-1:0] arb_pick_queue;
  output arb_charge_valid;
  output [QUEUE_W-1:0] arb_charge_queue;
  output [LEN_W-1:0] arb_charge_len;
  output [NUM_PRIOS*DEFICIT_W-1:0] arb_queue_deficit;
  output [NUM_NODES*DEFICIT_W-1:0] arb_node_deficit;
  output [OUT_CNT_W-1:0] arb_outstanding;
  output arb_err_rpt_empty;
  output arb_err_rpt_zero;

  reg arb_grant_valid_q;
  reg [QUEUE_W-1:0] arb_grant_queue_q;
  reg [OUT_CNT_W-1:0] arb_outstanding_q;
  reg [NODE_PTR_W-1:0] arb_node_ptr_q;
  wire arb_can_pick;
  wire arb_grant_free;

  // queue eligibility
  wire [NUM_PRIOS-1:0] arb_queue_eligible;

  assign arb_queue_eligible = backlog_nonempty & ~pause_paused & shaper_conform;

  // report intake
  wire arb_list_empty;
  wire [QUEUE_W-1:0] arb_list_head;
  wire arb_list_pop;
  wire [NODE_W-1:0] arb_charge_node;

  assign arb_list_pop = rpt_valid && !arb_list_empty;
  assign arb_charge_valid = arb_list_pop && (|rpt_len);
  assign arb_charge_queue = arb_list_head;
  assign arb_charge_len = rpt_len;
  assign arb_err_rpt_empty = rpt_valid && arb_list_empty;
  assign arb_err_rpt_zero = arb_list_pop && !(|rpt_len);
  assign arb_charge_node = cfg_queue_node[arb_list_head*NODE_W+:NODE_W];

  // per-queue masks and deficits
  wire [NUM_PRIOS-1:0] arb_queue_positive;
  wire [NUM_PRIOS-1:0] arb_queue_boost;
  wire [NUM_PRIOS-1:0] arb_queue_refill;
  wire [NUM_NODES-1:0] arb_node_grant;
  wire [NUM_NODES-1:0] arb_node_chosen_refill;
  wire [NUM_PRIOS-1:0] arb_queue_update;
  wire [NUM_PRIOS*DEFICIT_W-1:0] arb_queue_deficit_next;
  wire [NUM_NODES-1:0] arb_node_update;
  wire [NUM_NODES*DEFICIT_W-1:0] arb_node_deficit_next;

  genvar q;
  generate
    for (q = 0; q < NUM_PRIOS; q = q + 1) begin : g_queue
      localparam [QUEUE_W-1:0] QUEUE_ID = q;

      wire [NODE_W-1:0] node;
      wire charge;
      reg [DEFICIT_W-1:0] deficit;

      assign node = cfg_queue_node[q*NODE_W+:NODE_W];
      assign charge = arb_charge_valid && (arb_list_head == QUEUE_ID);
      assign arb_queue_refill[q] = arb_pick_valid && arb_queue_eligible[q] &&
          arb_node_chosen_refill[node];

      bv_sched_deficit u_deficit (
          .deficit(deficit),
          .quantum(cfg_queue_quantum[q*QUANTUM_W+:QUANTUM_W]),
          .len(rpt_len),
          .strict(cfg_queue_strict[q]),
          .empty(!backlog_nonempty[q]),
          .charge(charge),
          .refill(arb_queue_refill[q]),
          .positive(arb_queue_positive[q]),
          .boost(arb_queue_boost[q]),
          .update(arb_queue_update[q]),
          .deficit_next(arb_queue_deficit_next[q*DEFICIT_W+:DEFICIT_W])
      );

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          deficit <= {DEFICIT_W{1'b0}};
        end else if (arb_queue_update[q]) begin
          deficit <= arb_queue_deficit_next[q*DEFICIT_W+:DEFICIT_W];
        end
      end

      assign arb_queue_deficit[q*DEFICIT_W+:DEFICIT_W] = deficit;
    end
  endgenerate

  // queue picks and node deficits
  wire [NUM_NODES-1:0] arb_node_eligible;
  wire [NUM_NODES-1:0] arb_node_positive;
  wire [NUM_NODES-1:0] arb_node_boost;
  wire [NUM_NODES-1:0] arb_node_refill;
  wire [NUM_NODES-1:0] arb_queue_dwrr;
  wire [NUM_NODES-1:0] arb_queue_level_refill;
  wire [NUM_NODES*NUM_PRIOS-1:0] arb_queue_grant;
  wire arb_node_dwrr;
  wire arb_node_level_refill;
  wire [QUEUE_W-1:0] arb_pick_queue_index;
  wire [NODE_PTR_W-1:0] arb_pick_node_index;

  genvar n;
  generate
    for (n = 0; n < NUM_NODES; n = n + 1) begin : g_node
      localparam [NODE_W-1:0] NODE_ID = n;

      wire [NUM_PRIOS-1:0] member;
      wire [NUM_PRIOS-1:0] occupied;
      wire [NUM_PRIOS-1:0] eligible;
      wire empty;
      wire charge;
      reg [DEFICIT_W-1:0] deficit;
      reg [QUEUE_PTR_W-1:0] queue_ptr;

      for (q = 0; q < NUM_PRIOS; q = q + 1) begin : g_member
        assign member[q] = (cfg_queue_node[q*NODE_W+:NODE_W] == NODE_ID);
      end

      assign occupied = backlog_nonempty & member;
      assign eligible = arb_queue_eligible & member;
      assign empty = !(|occupied);
      assign arb_node_eligible[n] = |eligible;

      bv_sched_pick #(
          .N(NUM_PRIOS),
          .PTR_W(QUEUE_PTR_W)
      ) u_pick (
          .eligible(eligible),
          .strict(cfg_queue_strict),
          .positive(arb_queue_positive),
          .boost(arb_queue_boost),
          .ptr(queue_ptr),
          .grant(arb_queue_grant[n*NUM_PRIOS+:NUM_PRIOS]),
          .dwrr(arb_queue_dwrr[n]),
          .refill(arb_queue_level_refill[n])
      );

      // node deficit
      assign charge = arb_charge_valid && (arb_charge_node == NODE_ID);
      assign arb_node_refill[n] = arb_pick_valid && arb_node_level_refill && arb_node_eligible[n];

      bv_sched_deficit u_deficit (
          .deficit(deficit),
          .quantum(cfg_node_quantum[n*QUANTUM_W+:QUANTUM_W]),
          .len(rpt_len),
          .strict(cfg_node_strict[n]),
          .empty(empty),
          .charge(charge),
          .refill(arb_node_refill[n]),
          .positive(arb_node_positive[n]),
          .boost(arb_node_boost[n]),
          .update(arb_node_update[n]),
          .deficit_next(arb_node_deficit_next[n*DEFICIT_W+:DEFICIT_W])
      );

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          deficit <= {DEFICIT_W{1'b0}};
        end else if (arb_node_update[n]) begin
          deficit <= arb_node_deficit_next[n*DEFICIT_W+:DEFICIT_W];
        end
      end

      assign arb_node_deficit[n*DEFICIT_W+:DEFICIT_W] = deficit;

      // queue pointer
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          queue_ptr <= QUEUE_PTR_RESET;
        end else if (arb_pick_valid && arb_node_grant[n] && arb_queue_dwrr[n]) begin
          queue_ptr <= arb_pick_queue_index[QUEUE_PTR_W-1:0];
        end
      end
    end
  endgenerate

  // node-level pick
  bv_sched_pick #(
      .N(NUM_NODES),
      .PTR_W(NODE_PTR_W)
  ) u_node_pick (
      .eligible(arb_node_eligible),
      .strict(cfg_node_strict),
      .positive(arb_node_positive),
      .boost(arb_node_boost),
      .ptr(arb_node_ptr_q),
      .grant(arb_node_grant),
      .dwrr(arb_node_dwrr),
      .refill(arb_node_level_refill)
  );

  // queue pick of the chosen node
  wire [NUM_PRIOS-1:0] arb_pick_grant;

  generate
    for (q = 0; q < NUM_PRIOS; q = q + 1) begin : g_select
      wire [NUM_NODES-1:0] selected;

      for (n = 0; n < NUM_NODES; n = n + 1) begin : g_node_term
        assign selected[n] = arb_node_grant[n] && arb_queue_grant[n*NUM_PRIOS+q];
      end

      assign arb_pick_grant[q] = |selected;
    end
  endgenerate

  assign arb_node_chosen_refill = arb_node_grant & arb_queue_level_refill;

  bv_sched_encode #(
      .N(NUM_PRIOS),
      .INDEX_W(QUEUE_W)
  ) u_queue_encode (
      .onehot(arb_pick_grant),
      .index (arb_pick_queue_index)
  );

  bv_sched_encode #(
      .N(NUM_NODES),
      .INDEX_W(NODE_PTR_W)
  ) u_node_encode (
      .onehot(arb_node_grant),
      .index (arb_pick_node_index)
  );

  assign arb_grant_free = !arb_grant_valid_q || grant_ready;
  assign arb_can_pick = cfg_enable && arb_grant_free && (arb_outstanding_q != OUT_FULL) &&
      (|arb_node_eligible);
  assign arb_pick_valid = arb_can_pick;
  assign arb_pick_queue = arb_pick_queue_index;

  // node pointer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_node_ptr_q <= NODE_PTR_RESET;
    end else if (arb_pick_valid && arb_node_dwrr) begin
      arb_node_ptr_q <= arb_pick_node_index;
    end
  end

  // grant register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_grant_valid_q <= 1'b0;
    end else if (arb_pick_valid || (arb_grant_valid_q && grant_ready)) begin
      arb_grant_valid_q <= arb_pick_valid;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_grant_queue_q <= {QUEUE_W{1'b0}};
    end else if (arb_pick_valid) begin
      arb_grant_queue_q <= arb_pick_queue_index;
    end
  end

  // a separate count gates the pick at 32 because the list has no full flag
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_outstanding_q <= {OUT_CNT_W{1'b0}};
    end else if (arb_pick_valid != arb_list_pop) begin
      arb_outstanding_q <= arb_pick_valid ? arb_outstanding_q + 1'b1 : arb_outstanding_q - 1'b1;
    end
  end

  // the list's gates stay open through reset, so a simulation that starts with the reset
  // already low, and so sees no falling edge, still clears the flops behind them
  reg arb_list_force_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_list_force_q <= 1'b1;
    end else begin
      arb_list_force_q <= 1'b0;
    end
  end

  bv_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(OUT_DEPTH),
      .FALL_THROUGH(1)
  ) u_list (
      .clk(clk),
      .rst_n(rst_n),
      .gate_force(arb_list_force_q),
      .wr_en(arb_pick_valid),
      .wr_data(arb_pick_queue_index),
      .rd_en(arb_list_pop),
      .rd_data(arb_list_head),
      .empty(arb_list_empty)
  );

  assign arb_grant_valid = arb_grant_valid_q;
  assign arb_grant_queue = arb_grant_queue_q;
  assign arb_outstanding = arb_outstanding_q;

endmodule
