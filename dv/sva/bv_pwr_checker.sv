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
    .GROUPS(2 * NUM_QUEUES + NUM_GROUPS + NUM_STAT + 2 * NUM_PORTS + 15 * NUM_LANES + 8),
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
      pwr_stat_bank_en,
      pwr_force,
      pwr_enq_s0_en,
      pwr_rel_s0_en,
      pwr_enq_credit_en,
      pwr_rel_credit_en,
      pwr_enq_s1_en,
      pwr_rel_s1_en,
      pwr_enq_s2_en,
      pwr_rel_s2_en,
      pwr_enq_s3_en,
      pwr_rel_s3_en,
      pwr_batch_s1_en,
      pwr_batch_s2_en,
      pwr_batch_s3_en,
      pwr_group_en,
      pwr_queue_en,
      pwr_in_total_en,
      pwr_out_total_en,
      pwr_pool_en
    }),
    .update({(2 * NUM_QUEUES + NUM_GROUPS + NUM_STAT + 2 * NUM_PORTS + 15 * NUM_LANES + 8) {
      cfg_cg_force
    }}),
    .state({(2 * NUM_QUEUES + NUM_GROUPS + NUM_STAT + 2 * NUM_PORTS + 15 * NUM_LANES + 8) {1'b0}})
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

// s0 registers of the request lanes
bind bv_lane bv_pwr_checker #(
    .GROUPS(1),
    .WIDTH (REQ_W)
) u_pwr_s0_checker (
    .clk(clk),
    .rst_n(rst_n),
    .gate_en(s0_gate_en),
    .update(accept),
    .state(data_s0)
);

// lane credits
bind bv_credit bv_pwr_checker #(
    .GROUPS(1),
    .WIDTH (COUNT_W + 1)
) u_pwr_credit_checker (
    .clk(clk),
    .rst_n(rst_n),
    .gate_en(gate_en),
    .update(accept || taken || !ready_q),
    .state({used, ready_q})
);

// output fifo entries, head and pointers
bind bv_fifo bv_pwr_checker #(
    .GROUPS(STORE_DEPTH),
    .WIDTH (WIDTH)
) u_pwr_slot_checker (
    .clk(clk),
    .rst_n(rst_n),
    .gate_en(slot_gate_en),
    .update(slot_wr),
    .state(store_flat)
);

bind bv_fifo bv_pwr_checker #(
    .GROUPS(1),
    .WIDTH (1 + WIDTH + 2 * PTR_W + STORE_COUNT_W)
) u_pwr_ctrl_checker (
    .clk(clk),
    .rst_n(rst_n),
    .gate_en(ctrl_gate_en),
    .update(rd_en || store_rd || bypass || store_wr),
    .state({head_valid, head_data, wr_ptr, rd_ptr, store_count})
);

// commit path s1 and s2 of each lane, and the batch registers of both stages
bind bv_adm_operands bv_pwr_checker #(
    .GROUPS(2),
    .WIDTH (2 + LEN_W + TAG_W + GIDX_W + QIDX_W + 2 * PIDX_W + 3 * CNT_W + 2 * ALPHA_W)
) u_pwr_enq_s1_checker (
    .clk(clk),
    .rst_n(rst_n),
    .gate_en(pwr_enq_s1_en),
    .update(top_enq_valid_s0),
    .state({
      g_enq1[1].malformed_s1,
      g_enq1[1].len_s1,
      g_enq1[1].tag_s1,
      g_enq1[1].grp_s1,
      g_enq1[1].que_s1,
      g_enq1[1].in_pidx_s1,
      g_enq1[1].out_pidx_s1,
      g_enq1[1].res_g_s1,
      g_enq1[1].hdrm_limit_s1,
      g_enq1[1].alpha_g_s1,
      g_enq1[1].lossless_s1,
      g_enq1[1].res_q_s1,
      g_enq1[1].alpha_q_s1,
      g_enq1[0].malformed_s1,
      g_enq1[0].len_s1,
      g_enq1[0].tag_s1,
      g_enq1[0].grp_s1,
      g_enq1[0].que_s1,
      g_enq1[0].in_pidx_s1,
      g_enq1[0].out_pidx_s1,
      g_enq1[0].res_g_s1,
      g_enq1[0].hdrm_limit_s1,
      g_enq1[0].alpha_g_s1,
      g_enq1[0].lossless_s1,
      g_enq1[0].res_q_s1,
      g_enq1[0].alpha_q_s1
    })
);

bind bv_adm_operands bv_pwr_checker #(
    .GROUPS(2),
    .WIDTH (4 + LEN_W + TAG_W + GIDX_W + QIDX_W + 2 * PIDX_W + CURVE_SEL_W)
) u_pwr_rel_s1_checker (
    .clk(clk),
    .rst_n(rst_n),
    .gate_en(pwr_rel_s1_en),
    .update(top_rel_valid_s0),
    .state({
      g_rel1[1].malformed_s1,
      g_rel1[1].len_s1,
      g_rel1[1].tag_s1,
      g_rel1[1].ect_s1,
      g_rel1[1].grp_s1,
      g_rel1[1].que_s1,
      g_rel1[1].in_pidx_s1,
      g_rel1[1].out_pidx_s1,
      g_rel1[1].ecn_en_s1,
      g_rel1[1].ewma_en_s1,
      g_rel1[1].curve_s1,
      g_rel1[0].malformed_s1,
      g_rel1[0].len_s1,
      g_rel1[0].tag_s1,
      g_rel1[0].ect_s1,
      g_rel1[0].grp_s1,
      g_rel1[0].que_s1,
      g_rel1[0].in_pidx_s1,
      g_rel1[0].out_pidx_s1,
      g_rel1[0].ecn_en_s1,
      g_rel1[0].ewma_en_s1,
      g_rel1[0].curve_s1
    })
);

bind bv_adm_operands bv_pwr_checker #(
    .GROUPS(2),
    .WIDTH (2 + LEN_W + TAG_W + GIDX_W + QIDX_W + 2 * PIDX_W + 5 * ROOM_W + 8)
) u_pwr_enq_s2_checker (
    .clk(clk),
    .rst_n(rst_n),
    .gate_en(pwr_enq_s2_en),
    .update(enq_valid_s1),
    .state({
      g_enq2[1].malformed_s2,
      g_enq2[1].len_s2,
      g_enq2[1].tag_s2,
      g_enq2[1].grp_s2,
      g_enq2[1].que_s2,
      g_enq2[1].in_pidx_s2,
      g_enq2[1].out_pidx_s2,
      g_enq2[1].lossless_s2,
      g_enq2[1].room_gr_s2,
      g_enq2[1].room_gs_s2,
      g_enq2[1].room_gh_s2,
      g_enq2[1].room_qr_s2,
      g_enq2[1].room_qs_s2,
      g_enq2[1].grp_match_s2,
      g_enq2[1].que_match_s2,
      g_enq2[0].malformed_s2,
      g_enq2[0].len_s2,
      g_enq2[0].tag_s2,
      g_enq2[0].grp_s2,
      g_enq2[0].que_s2,
      g_enq2[0].in_pidx_s2,
      g_enq2[0].out_pidx_s2,
      g_enq2[0].lossless_s2,
      g_enq2[0].room_gr_s2,
      g_enq2[0].room_gs_s2,
      g_enq2[0].room_gh_s2,
      g_enq2[0].room_qr_s2,
      g_enq2[0].room_qs_s2,
      g_enq2[0].grp_match_s2,
      g_enq2[0].que_match_s2
    })
);

bind bv_adm_operands bv_pwr_checker #(
    .GROUPS(2),
    .WIDTH (4 + LEN_W + TAG_W + GIDX_W + QIDX_W + 2 * PIDX_W + CURVE_SEL_W + 5 * ROOM_W + 8)
) u_pwr_rel_s2_checker (
    .clk(clk),
    .rst_n(rst_n),
    .gate_en(pwr_rel_s2_en),
    .update(rel_valid_s1),
    .state({
      g_rel2[1].malformed_s2,
      g_rel2[1].len_s2,
      g_rel2[1].tag_s2,
      g_rel2[1].ect_s2,
      g_rel2[1].grp_s2,
      g_rel2[1].que_s2,
      g_rel2[1].in_pidx_s2,
      g_rel2[1].out_pidx_s2,
      g_rel2[1].ecn_en_s2,
      g_rel2[1].ewma_en_s2,
      g_rel2[1].curve_s2,
      g_rel2[1].cnt_gt_s2,
      g_rel2[1].cnt_gh_s2,
      g_rel2[1].cnt_gs_s2,
      g_rel2[1].cnt_qt_s2,
      g_rel2[1].cnt_qs_s2,
      g_rel2[1].grp_match_s2,
      g_rel2[1].que_match_s2,
      g_rel2[0].malformed_s2,
      g_rel2[0].len_s2,
      g_rel2[0].tag_s2,
      g_rel2[0].ect_s2,
      g_rel2[0].grp_s2,
      g_rel2[0].que_s2,
      g_rel2[0].in_pidx_s2,
      g_rel2[0].out_pidx_s2,
      g_rel2[0].ecn_en_s2,
      g_rel2[0].ewma_en_s2,
      g_rel2[0].curve_s2,
      g_rel2[0].cnt_gt_s2,
      g_rel2[0].cnt_gh_s2,
      g_rel2[0].cnt_gs_s2,
      g_rel2[0].cnt_qt_s2,
      g_rel2[0].cnt_qs_s2,
      g_rel2[0].grp_match_s2,
      g_rel2[0].que_match_s2
    })
);

bind bv_adm_operands bv_pwr_checker #(
    .GROUPS(1),
    .WIDTH (2 * BASE_W + EWMA_WEIGHT_W)
) u_pwr_batch_s1_checker (
    .clk(clk),
    .rst_n(rst_n),
    .gate_en(pwr_batch_s1_en),
    .update((top_enq_valid_s0 != 2'b00) || (top_rel_valid_s0 != 2'b00)),
    .state({pool_us_room_s1, pool_uh_room_s1, ewma_weight_s1})
);

bind bv_adm_operands bv_pwr_checker #(
    .GROUPS(1),
    .WIDTH (2 * ROOM_W + 4 + 2 * PART_W + EWMA_WEIGHT_W)
) u_pwr_batch_s2_checker (
    .clk(clk),
    .rst_n(rst_n),
    .gate_en(pwr_batch_s2_en),
    .update((enq_valid_s1 != 2'b00) || (rel_valid_s1 != 2'b00)),
    .state({
      pool_room_us_s2,
      pool_room_uh_s2,
      enq_same_grp_s2,
      enq_same_que_s2,
      enq_len_pair_s2,
      rel_same_grp_s2,
      rel_same_que_s2,
      rel_len_pair_s2,
      ewma_weight_s2
    })
);

// commit path s3 of each lane and the batch weight
bind bv_adm bv_pwr_checker #(
    .GROUPS(2),
    .WIDTH (GIDX_W + QIDX_W + 2 * PIDX_W + 6 * LEN_W + REASON_W + TAG_W)
) u_pwr_enq_s3_checker (
    .clk(clk),
    .rst_n(rst_n),
    .gate_en(pwr_enq_s3_en),
    .update(enq_valid_s2),
    .state({
      g_enq3[1].grp_s3,
      g_enq3[1].que_s3,
      g_enq3[1].in_pidx_s3,
      g_enq3[1].out_pidx_s3,
      g_enq3[1].len_s3,
      g_enq3[1].gr_s3,
      g_enq3[1].gs_s3,
      g_enq3[1].gh_s3,
      g_enq3[1].qr_s3,
      g_enq3[1].qs_s3,
      g_enq3[1].reason_s3,
      g_enq3[1].tag_s3,
      g_enq3[0].grp_s3,
      g_enq3[0].que_s3,
      g_enq3[0].in_pidx_s3,
      g_enq3[0].out_pidx_s3,
      g_enq3[0].len_s3,
      g_enq3[0].gr_s3,
      g_enq3[0].gs_s3,
      g_enq3[0].gh_s3,
      g_enq3[0].qr_s3,
      g_enq3[0].qs_s3,
      g_enq3[0].reason_s3,
      g_enq3[0].tag_s3
    })
);

bind bv_adm bv_pwr_checker #(
    .GROUPS(2),
    .WIDTH (GIDX_W + QIDX_W + 2 * PIDX_W + 6 * LEN_W + 3 + RERR_W + CURVE_SEL_W + TAG_W)
) u_pwr_rel_s3_checker (
    .clk(clk),
    .rst_n(rst_n),
    .gate_en(pwr_rel_s3_en),
    .update(rel_valid_s2),
    .state({
      g_rel3[1].grp_s3,
      g_rel3[1].que_s3,
      g_rel3[1].in_pidx_s3,
      g_rel3[1].out_pidx_s3,
      g_rel3[1].len_s3,
      g_rel3[1].gr_s3,
      g_rel3[1].gs_s3,
      g_rel3[1].gh_s3,
      g_rel3[1].qr_s3,
      g_rel3[1].qs_s3,
      g_rel3[1].ect_s3,
      g_rel3[1].ecn_en_s3,
      g_rel3[1].ewma_en_s3,
      g_rel3[1].error_s3,
      g_rel3[1].curve_s3,
      g_rel3[1].tag_s3,
      g_rel3[0].grp_s3,
      g_rel3[0].que_s3,
      g_rel3[0].in_pidx_s3,
      g_rel3[0].out_pidx_s3,
      g_rel3[0].len_s3,
      g_rel3[0].gr_s3,
      g_rel3[0].gs_s3,
      g_rel3[0].gh_s3,
      g_rel3[0].qr_s3,
      g_rel3[0].qs_s3,
      g_rel3[0].ect_s3,
      g_rel3[0].ecn_en_s3,
      g_rel3[0].ewma_en_s3,
      g_rel3[0].error_s3,
      g_rel3[0].curve_s3,
      g_rel3[0].tag_s3
    })
);

bind bv_adm bv_pwr_checker #(
    .GROUPS(1),
    .WIDTH (EWMA_WEIGHT_W)
) u_pwr_batch_s3_checker (
    .clk(clk),
    .rst_n(rst_n),
    .gate_en(pwr_batch_s3_en),
    .update((enq_valid_s2 != 2'b00) || (rel_valid_s2 != 2'b00)),
    .state(adm_ewma_weight_s3)
);

// counter bank: prefetch and release depths of each lane
bind bv_acct bv_pwr_checker #(
    .GROUPS(2),
    .WIDTH (5 * CNT_W)
) u_pwr_enq_prefetch_checker (
    .clk(clk),
    .rst_n(rst_n),
    .gate_en(pwr_enq_s1_en),
    .update(top_enq_valid_s0),
    .state({
      g_prefetch[1].enq_gr,
      g_prefetch[1].enq_gs,
      g_prefetch[1].enq_gh,
      g_prefetch[1].enq_qr,
      g_prefetch[1].enq_qs,
      g_prefetch[0].enq_gr,
      g_prefetch[0].enq_gs,
      g_prefetch[0].enq_gh,
      g_prefetch[0].enq_qr,
      g_prefetch[0].enq_qs
    })
);

bind bv_acct bv_pwr_checker #(
    .GROUPS(2),
    .WIDTH (5 * CNT_W)
) u_pwr_rel_prefetch_checker (
    .clk(clk),
    .rst_n(rst_n),
    .gate_en(pwr_rel_s1_en),
    .update(top_rel_valid_s0),
    .state({
      g_prefetch[1].rel_gr,
      g_prefetch[1].rel_gs,
      g_prefetch[1].rel_gh,
      g_prefetch[1].rel_qr,
      g_prefetch[1].rel_qs,
      g_prefetch[0].rel_gr,
      g_prefetch[0].rel_gs,
      g_prefetch[0].rel_gh,
      g_prefetch[0].rel_qr,
      g_prefetch[0].rel_qs
    })
);

bind bv_acct bv_pwr_checker #(
    .GROUPS(2),
    .WIDTH (CNT_W)
) u_pwr_depth_s2_checker (
    .clk(clk),
    .rst_n(rst_n),
    .gate_en(pwr_rel_s2_en),
    .update(adm_rel_valid_s1),
    .state(rel_depth_s2)
);

bind bv_acct bv_pwr_checker #(
    .GROUPS(2),
    .WIDTH (2 * CNT_W)
) u_pwr_depth_s3_checker (
    .clk(clk),
    .rst_n(rst_n),
    .gate_en(pwr_rel_s3_en),
    .update(adm_rel_valid_s2),
    .state({
      g_depth3[1].depth_start_q,
      g_depth3[1].depth_end_q,
      g_depth3[0].depth_start_q,
      g_depth3[0].depth_end_q
    })
);

// counter sets of each group and queue, port totals and pools
bind bv_acct bv_pwr_checker #(
    .GROUPS(NUM_GROUPS),
    .WIDTH (CNT_W)
) u_pwr_group_res_checker (
    .clk(clk),
    .rst_n(rst_n),
    .gate_en(pwr_group_en),
    .update(group_update),
    .state(acct_g_res_use)
);

bind bv_acct bv_pwr_checker #(
    .GROUPS(NUM_GROUPS),
    .WIDTH (CNT_W)
) u_pwr_group_sh_checker (
    .clk(clk),
    .rst_n(rst_n),
    .gate_en(pwr_group_en),
    .update(group_update),
    .state(acct_g_sh_use)
);

bind bv_acct bv_pwr_checker #(
    .GROUPS(NUM_GROUPS),
    .WIDTH (CNT_W)
) u_pwr_group_hr_checker (
    .clk(clk),
    .rst_n(rst_n),
    .gate_en(pwr_group_en),
    .update(group_update),
    .state(acct_g_hr_use)
);

bind bv_acct bv_pwr_checker #(
    .GROUPS(NUM_QUEUES),
    .WIDTH (CNT_W)
) u_pwr_queue_res_checker (
    .clk(clk),
    .rst_n(rst_n),
    .gate_en(pwr_queue_en),
    .update(queue_update),
    .state(acct_q_res_use)
);

bind bv_acct bv_pwr_checker #(
    .GROUPS(NUM_QUEUES),
    .WIDTH (CNT_W)
) u_pwr_queue_sh_checker (
    .clk(clk),
    .rst_n(rst_n),
    .gate_en(pwr_queue_en),
    .update(queue_update),
    .state(acct_q_sh_use)
);

bind bv_acct bv_pwr_checker #(
    .GROUPS(NUM_PORTS),
    .WIDTH (CNT_W)
) u_pwr_in_total_checker (
    .clk(clk),
    .rst_n(rst_n),
    .gate_en(pwr_in_total_en),
    .update(in_update),
    .state(acct_in_total)
);

bind bv_acct bv_pwr_checker #(
    .GROUPS(NUM_PORTS),
    .WIDTH (CNT_W)
) u_pwr_out_total_checker (
    .clk(clk),
    .rst_n(rst_n),
    .gate_en(pwr_out_total_en),
    .update(out_update),
    .state(acct_out_total)
);

bind bv_acct bv_pwr_checker #(
    .GROUPS(1),
    .WIDTH (3 * CNT_W)
) u_pwr_pool_checker (
    .clk(clk),
    .rst_n(rst_n),
    .gate_en(pwr_pool_en),
    .update(pool_update),
    .state({acct_in_sh_use, acct_out_sh_use, acct_hr_use})
);
