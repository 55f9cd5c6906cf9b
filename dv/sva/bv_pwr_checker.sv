module bv_pwr_checker (
    clk,
    rst_n,
    gate_en,
    update,
    state
);

  parameter GROUPS = 1;
  parameter WIDTH = 1;

  localparam AGE_W = 2;
  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};

  input clk;
  input rst_n;
  input [GROUPS-1:0] gate_en;
  input [GROUPS-1:0] update;
  input [GROUPS*WIDTH-1:0] state;

  // Nothing is checked before the first reset, because every register of the
  // design starts random in simulation. The flag relies on its initial value.
  reg reset_seen;
  reg [AGE_W-1:0] age;
  wire checking;

  initial reset_seen = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
      age <= {AGE_W{1'b0}};
    end else if (age != AGE_MAX) begin
      age <= age + 1'b1;
    end
  end

  assign checking = reset_seen && (age != {AGE_W{1'b0}});

  // history in plain registers, as $past of a generate-loop net is not
  // reliable in Verilator
  reg [GROUPS-1:0] gate_en_prev;
  reg [GROUPS*WIDTH-1:0] state_prev;

  always @(posedge clk) begin
    gate_en_prev <= gate_en;
    state_prev   <= state;
  end

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      wire changed;

      assign changed = state[group*WIDTH+:WIDTH] != state_prev[group*WIDTH+:WIDTH];

      // every functional update finds its clock enabled
      a_update_enabled :
      assert property (@(posedge clk) disable iff (!rst_n) checking && update[group] |->
          gate_en[group]);

      // a register of the group changes only at an enabled edge
      a_change_enabled :
      assert property (@(posedge clk) disable iff (!rst_n) checking && changed |->
          gate_en_prev[group]);

      c_gated :
      cover property (@(posedge clk) disable iff (!rst_n) checking && !gate_en[group]);

      c_enabled :
      cover property (@(posedge clk) disable iff (!rst_n) update[group] && gate_en[group]);
    end
  endgenerate

endmodule

// forced enables
bind bv_pwr bv_pwr_checker #(
    .GROUPS(NUM_QUEUES + NUM_STAT + 5 * NUM_LANES + 3),
    .WIDTH (1)
) u_pwr_force_checker (
    .clk(clk),
    .rst_n(rst_n),
    .gate_en({
      pwr_curve_pend_en,
      pwr_curve_batch_en,
      pwr_ewma_en,
      pwr_rel_s4_en,
      pwr_rel_s5_en,
      pwr_curve_s4_en,
      pwr_curve_s5_en,
      pwr_lfsr_en,
      pwr_stat_acc_en,
      pwr_stat_bank_en
    }),
    .update({(NUM_QUEUES + NUM_STAT + 5 * NUM_LANES + 3) {cfg_cg_force}}),
    .state({(NUM_QUEUES + NUM_STAT + 5 * NUM_LANES + 3) {1'b0}})
);

// curve copies
bind bv_ecn bv_pwr_checker #(
    .GROUPS(1),
    .WIDTH (CURVE_K_W + CURVE_P_W + CURVE_SLOPE_W)
) u_pwr_pend_checker (
    .clk(clk),
    .rst_n(rst_n),
    .gate_en(pwr_curve_pend_en),
    .update(csr_commit),
    .state({pend_curve_k, pend_curve_p, pend_curve_slope})
);

bind bv_ecn bv_pwr_checker #(
    .GROUPS(1),
    .WIDTH (CURVE_K_W + CURVE_P_W + CURVE_SLOPE_W)
) u_pwr_batch_checker (
    .clk(clk),
    .rst_n(rst_n),
    .gate_en(pwr_curve_batch_en),
    .update(commit_q2),
    .state({batch_curve_k, batch_curve_p, batch_curve_slope})
);

// ewma registers
bind bv_ecn bv_pwr_checker #(
    .GROUPS(NUM_QUEUES),
    .WIDTH (EWMA_W)
) u_pwr_ewma_checker (
    .clk(clk),
    .rst_n(rst_n),
    .gate_en(pwr_ewma_en),
    .update(ewma_update),
    .state(ecn_q_ewma)
);

// lane stages
bind bv_ecn bv_pwr_checker #(
    .GROUPS(NUM_LANES),
    .WIDTH (2 + RERR_W + TAG_W + QIDX_W)
) u_pwr_s4_checker (
    .clk(clk),
    .rst_n(rst_n),
    .gate_en(pwr_rel_s4_en),
    .update(adm_rel_valid_s3 | {g_lane[1].valid_s4, g_lane[0].valid_s4}),
    .state({
      g_lane[1].valid_s4,
      g_lane[1].compare_s4,
      g_lane[1].error_s4,
      g_lane[1].tag_s4,
      g_lane[1].queue_s4,
      g_lane[0].valid_s4,
      g_lane[0].compare_s4,
      g_lane[0].error_s4,
      g_lane[0].tag_s4,
      g_lane[0].queue_s4
    })
);

bind bv_ecn bv_pwr_checker #(
    .GROUPS(NUM_LANES),
    .WIDTH (2 + RERR_W + TAG_W + QIDX_W)
) u_pwr_s5_checker (
    .clk(clk),
    .rst_n(rst_n),
    .gate_en(pwr_rel_s5_en),
    .update({g_lane[1].valid_s4 | g_lane[1].valid_s5, g_lane[0].valid_s4 | g_lane[0].valid_s5}),
    .state({
      g_lane[1].valid_s5,
      g_lane[1].compare_s5,
      g_lane[1].error_s5,
      g_lane[1].tag_s5,
      g_lane[1].queue_s5,
      g_lane[0].valid_s5,
      g_lane[0].compare_s5,
      g_lane[0].error_s5,
      g_lane[0].tag_s5,
      g_lane[0].queue_s5
    })
);

// curve stages of each lane
bind bv_ecn bv_pwr_checker #(
    .GROUPS(NUM_LANES),
    .WIDTH (CNT_W + PROB_W + 2 * SLOPE_TERM_W)
) u_pwr_curve_s4_checker (
    .clk(clk),
    .rst_n(rst_n),
    .gate_en(pwr_curve_s4_en),
    .update(lane_compare_s3),
    .state({
      g_lane[1].u_curve.offset_s4,
      g_lane[1].u_curve.start_s4,
      g_lane[1].u_curve.slope_s4,
      g_lane[0].u_curve.offset_s4,
      g_lane[0].u_curve.start_s4,
      g_lane[0].u_curve.slope_s4
    })
);

bind bv_ecn bv_pwr_checker #(
    .GROUPS(NUM_LANES),
    .WIDTH (PROB_W)
) u_pwr_curve_s5_checker (
    .clk(clk),
    .rst_n(rst_n),
    .gate_en(pwr_curve_s5_en),
    .update({g_lane[1].compare_s4, g_lane[0].compare_s4}),
    .state({g_lane[1].u_curve.prob_s5, g_lane[0].u_curve.prob_s5})
);

// lfsr lanes
bind bv_ecn_lfsr bv_pwr_checker #(
    .GROUPS(1),
    .WIDTH (PROB_W)
) u_pwr_lfsr_checker (
    .clk(clk),
    .rst_n(rst_n),
    .gate_en(lfsr_en),
    .update(lfsr_advance),
    .state(lfsr_q)
);

// statistics accumulators
bind bv_stat bv_pwr_checker #(
    .GROUPS(NUM_STAT),
    .WIDTH (ACC_W)
) u_pwr_acc_checker (
    .clk(clk),
    .rst_n(rst_n),
    .gate_en(acc_gate_en),
    .update(acc_update),
    .state(acc_flat)
);

// statistics bank and its control
bind bv_stat bv_pwr_checker #(
    .GROUPS(1),
    .WIDTH (5 + STAT_IDX_W + ACC_W + 3 * STAT_W)
) u_pwr_bank_checker (
    .clk(clk),
    .rst_n(rst_n),
    .gate_en(bank_gate_en),
    .update(op_issue || wb_valid || fwd_hit || ack_q || apb_issue || bank_wr_en),
    .state({
      req_taken,
      wb_valid,
      wb_read,
      wb_index,
      wb_snapshot,
      fwd_hit,
      fwd_word,
      ack_q,
      data_q,
      u_bank.rd_data
    })
);
