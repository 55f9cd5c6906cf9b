module bv_pwr (
    clk,
    rst_n,
    cfg_cg_force,
    csr_commit,
    csr_stat_req,
    csr_stat_index,
    top_enq_accept,
    top_rel_accept,
    top_enq_ready,
    top_rel_ready,
    top_vrd_taken,
    top_rsp_taken,
    top_enq_valid_s0,
    top_rel_valid_s0,
    adm_enq_valid_s1,
    adm_rel_valid_s1,
    adm_enq_valid_s2,
    adm_rel_valid_s2,
    adm_rel_group_s3,
    adm_vrd_valid_s3,
    adm_drop_queue_s3,
    adm_hovf_group_s3,
    adm_rel_valid_s3,
    adm_rel_ect_s3,
    adm_rel_ecn_en_s3,
    adm_rel_ewma_en_s3,
    adm_rel_queue_s3,
    ecn_mark_queue_s5,
    pfc_xoff,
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
);

  parameter NUM_PORTS = 4;
  parameter NUM_PRIOS = 8;
  parameter NUM_CELLS = 16384;

  `include "bv_defs.vh"
  `include "bv_widths.vh"

  localparam NUM_LANES = 2;
  localparam DROP_BASE = 0;
  localparam MARK_BASE = NUM_QUEUES;
  localparam XOFF_BASE = 2 * NUM_QUEUES;
  localparam HOVF_BASE = 2 * NUM_QUEUES + NUM_GROUPS;

  input clk;
  input rst_n;
  input cfg_cg_force;
  input csr_commit;
  input csr_stat_req;
  input [STAT_IDX_W-1:0] csr_stat_index;
  input [NUM_LANES-1:0] top_enq_accept;
  input [NUM_LANES-1:0] top_rel_accept;
  input [NUM_LANES-1:0] top_enq_ready;
  input [NUM_LANES-1:0] top_rel_ready;
  input [NUM_LANES-1:0] top_vrd_taken;
  input [NUM_LANES-1:0] top_rsp_taken;
  input [NUM_LANES-1:0] top_enq_valid_s0;
  input [NUM_LANES-1:0] top_rel_valid_s0;
  input [NUM_LANES-1:0] adm_enq_valid_s1;
  input [NUM_LANES-1:0] adm_rel_valid_s1;
  input [NUM_LANES-1:0] adm_enq_valid_s2;
  input [NUM_LANES-1:0] adm_rel_valid_s2;
  input [NUM_LANES*GIDX_W-1:0] adm_rel_group_s3;
  input [NUM_LANES-1:0] adm_vrd_valid_s3;
  input [NUM_LANES*QIDX_W-1:0] adm_drop_queue_s3;
  input [NUM_LANES*GIDX_W-1:0] adm_hovf_group_s3;
  input [NUM_LANES-1:0] adm_rel_valid_s3;
  input [NUM_LANES-1:0] adm_rel_ect_s3;
  input [NUM_LANES-1:0] adm_rel_ecn_en_s3;
  input [NUM_LANES-1:0] adm_rel_ewma_en_s3;
  input [NUM_LANES*QIDX_W-1:0] adm_rel_queue_s3;
  input [NUM_LANES*QIDX_W-1:0] ecn_mark_queue_s5;
  input [NUM_GROUPS-1:0] pfc_xoff;
  output pwr_curve_pend_en;
  output pwr_curve_batch_en;
  output [NUM_QUEUES-1:0] pwr_ewma_en;
  output [NUM_LANES-1:0] pwr_rel_s4_en;
  output [NUM_LANES-1:0] pwr_rel_s5_en;
  output [NUM_LANES-1:0] pwr_curve_s4_en;
  output [NUM_LANES-1:0] pwr_curve_s5_en;
  output [NUM_LANES-1:0] pwr_lfsr_en;
  output [NUM_STAT-1:0] pwr_stat_acc_en;
  output pwr_stat_bank_en;
  output pwr_force;
  output [NUM_LANES-1:0] pwr_enq_s0_en;
  output [NUM_LANES-1:0] pwr_rel_s0_en;
  output [NUM_LANES-1:0] pwr_enq_credit_en;
  output [NUM_LANES-1:0] pwr_rel_credit_en;
  output [NUM_LANES-1:0] pwr_enq_s1_en;
  output [NUM_LANES-1:0] pwr_rel_s1_en;
  output [NUM_LANES-1:0] pwr_enq_s2_en;
  output [NUM_LANES-1:0] pwr_rel_s2_en;
  output [NUM_LANES-1:0] pwr_enq_s3_en;
  output [NUM_LANES-1:0] pwr_rel_s3_en;
  output pwr_batch_s1_en;
  output pwr_batch_s2_en;
  output pwr_batch_s3_en;
  output [NUM_GROUPS-1:0] pwr_group_en;
  output [NUM_QUEUES-1:0] pwr_queue_en;
  output [NUM_PORTS-1:0] pwr_in_total_en;
  output [NUM_PORTS-1:0] pwr_out_total_en;
  output pwr_pool_en;

  // Every enable is held high through reset. The flops behind the gates clear
  // asynchronously, but simulation sees no reset edge when rst_n is already low
  // at time zero, so the clock keeps running to apply the reset. rst_n is a term
  // of its own, because out_of_reset also starts random and could shut the gates
  // at the first edge.
  reg  out_of_reset;
  wire force_on;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset <= 1'b0;
    end else begin
      out_of_reset <= 1'b1;
    end
  end

  assign force_on  = cfg_cg_force || !rst_n || !out_of_reset;
  assign pwr_force = force_on;

  // commit delay of the batch curve copy
  reg commit_q1;
  reg commit_q2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_q1 <= 1'b0;
      commit_q2 <= 1'b0;
    end else begin
      commit_q1 <= csr_commit;
      commit_q2 <= commit_q1;
    end
  end

  assign pwr_curve_pend_en  = force_on || csr_commit;
  assign pwr_curve_batch_en = force_on || commit_q2;

  // The error code is left out of the compare candidate, because the count
  // check behind it is the latest compare of the commit logic.
  wire [NUM_LANES-1:0] rel_compare_s3;

  assign rel_compare_s3 = adm_rel_valid_s3 & adm_rel_ect_s3 & adm_rel_ecn_en_s3;

  // release lane copies, s4 and s5
  reg [NUM_LANES-1:0] rel_valid_s4;
  reg [NUM_LANES-1:0] rel_valid_s5;
  reg [NUM_LANES-1:0] rel_compare_s4;
  reg [NUM_LANES-1:0] rel_compare_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_valid_s4   <= {NUM_LANES{1'b0}};
      rel_valid_s5   <= {NUM_LANES{1'b0}};
      rel_compare_s4 <= {NUM_LANES{1'b0}};
      rel_compare_s5 <= {NUM_LANES{1'b0}};
    end else begin
      rel_valid_s4   <= adm_rel_valid_s3;
      rel_valid_s5   <= rel_valid_s4;
      rel_compare_s4 <= rel_compare_s3;
      rel_compare_s5 <= rel_compare_s4;
    end
  end

  assign pwr_rel_s4_en   = {NUM_LANES{force_on}} | adm_rel_valid_s3 | rel_valid_s4;
  assign pwr_rel_s5_en   = {NUM_LANES{force_on}} | rel_valid_s4 | rel_valid_s5;
  assign pwr_curve_s4_en = {NUM_LANES{force_on}} | rel_compare_s3;
  assign pwr_curve_s5_en = {NUM_LANES{force_on}} | rel_compare_s4;
  assign pwr_lfsr_en     = {NUM_LANES{force_on}} | rel_compare_s5;

  // apb read of a statistic clears its accumulator
  wire [NUM_STAT-1:0] stat_read_hit;

  genvar entry;
  generate
    for (entry = 0; entry < NUM_STAT; entry = entry + 1) begin : g_entry
      localparam [STAT_IDX_W-1:0] ENTRY_ID = entry;

      assign stat_read_hit[entry] = csr_stat_req && (csr_stat_index == ENTRY_ID);
    end
  endgenerate

  // queue decode, ewma and statistics
  wire [NUM_QUEUES-1:0] drop_hit;
  wire [NUM_QUEUES-1:0] mark_hit;

  genvar queue;
  generate
    for (queue = 0; queue < NUM_QUEUES; queue = queue + 1) begin : g_queue
      localparam [QIDX_W-1:0] QUEUE_ID = queue;

      wire [NUM_LANES-1:0] ewma_lane;
      wire [NUM_LANES-1:0] drop_lane;
      wire [NUM_LANES-1:0] mark_lane;

      assign ewma_lane[0] = adm_rel_valid_s3[0] && adm_rel_ewma_en_s3[0] &&
          (adm_rel_queue_s3[0+:QIDX_W] == QUEUE_ID);
      assign ewma_lane[1] = adm_rel_valid_s3[1] && adm_rel_ewma_en_s3[1] &&
          (adm_rel_queue_s3[QIDX_W+:QIDX_W] == QUEUE_ID);

      // any enqueue of the queue may be dropped
      assign drop_lane[0] = adm_vrd_valid_s3[0] && (adm_drop_queue_s3[0+:QIDX_W] == QUEUE_ID);
      assign drop_lane[1] = adm_vrd_valid_s3[1] && (adm_drop_queue_s3[QIDX_W+:QIDX_W] == QUEUE_ID);

      // any compared release of the queue may be marked
      assign mark_lane[0] = rel_compare_s5[0] && (ecn_mark_queue_s5[0+:QIDX_W] == QUEUE_ID);
      assign mark_lane[1] = rel_compare_s5[1] && (ecn_mark_queue_s5[QIDX_W+:QIDX_W] == QUEUE_ID);

      assign pwr_ewma_en[queue] = force_on || (ewma_lane != {NUM_LANES{1'b0}});
      assign drop_hit[queue] = drop_lane != {NUM_LANES{1'b0}};
      assign mark_hit[queue] = mark_lane != {NUM_LANES{1'b0}};
    end
  endgenerate

  // group decode, statistics
  wire [NUM_GROUPS-1:0] hovf_hit;

  genvar group;
  generate
    for (group = 0; group < NUM_GROUPS; group = group + 1) begin : g_group
      localparam [GIDX_W-1:0] GROUP_ID = group;

      wire [NUM_LANES-1:0] hovf_lane;

      // any enqueue of the group may overflow the headroom
      assign hovf_lane[0] = adm_vrd_valid_s3[0] && (adm_hovf_group_s3[0+:GIDX_W] == GROUP_ID);
      assign hovf_lane[1] = adm_vrd_valid_s3[1] && (adm_hovf_group_s3[GIDX_W+:GIDX_W] == GROUP_ID);

      assign hovf_hit[group] = hovf_lane != {NUM_LANES{1'b0}};
    end
  endgenerate

  // statistics accumulators and bank
  wire [NUM_STAT-1:0] stat_event;

  assign stat_event[DROP_BASE+:NUM_QUEUES] = drop_hit;
  assign stat_event[MARK_BASE+:NUM_QUEUES] = mark_hit;
  assign stat_event[XOFF_BASE+:NUM_GROUPS] = pfc_xoff;
  assign stat_event[HOVF_BASE+:NUM_GROUPS] = hovf_hit;

  assign pwr_stat_acc_en = {NUM_STAT{force_on}} | stat_event | stat_read_hit;
  assign pwr_stat_bank_en = force_on || csr_stat_req;

  // request lanes, s0 registers and credits
  assign pwr_enq_s0_en = {NUM_LANES{force_on}} | top_enq_accept;
  assign pwr_rel_s0_en = {NUM_LANES{force_on}} | top_rel_accept;
  assign pwr_enq_credit_en = {NUM_LANES{force_on}} | top_enq_accept | top_vrd_taken |
      ~top_enq_ready;
  assign pwr_rel_credit_en = {NUM_LANES{force_on}} | top_rel_accept | top_rsp_taken |
      ~top_rel_ready;

  // commit path stages, each by the valid of the stage before it
  assign pwr_enq_s1_en = {NUM_LANES{force_on}} | top_enq_valid_s0;
  assign pwr_rel_s1_en = {NUM_LANES{force_on}} | top_rel_valid_s0;
  assign pwr_enq_s2_en = {NUM_LANES{force_on}} | adm_enq_valid_s1;
  assign pwr_rel_s2_en = {NUM_LANES{force_on}} | adm_rel_valid_s1;
  assign pwr_enq_s3_en = {NUM_LANES{force_on}} | adm_enq_valid_s2;
  assign pwr_rel_s3_en = {NUM_LANES{force_on}} | adm_rel_valid_s2;

  assign pwr_batch_s1_en = force_on || (top_enq_valid_s0 != {NUM_LANES{1'b0}}) ||
      (top_rel_valid_s0 != {NUM_LANES{1'b0}});
  assign pwr_batch_s2_en = force_on || (adm_enq_valid_s1 != {NUM_LANES{1'b0}}) ||
      (adm_rel_valid_s1 != {NUM_LANES{1'b0}});
  assign pwr_batch_s3_en = force_on || (adm_enq_valid_s2 != {NUM_LANES{1'b0}}) ||
      (adm_rel_valid_s2 != {NUM_LANES{1'b0}});

  // Every lane of the batch at s3 is a counter update slot. Its group and queue
  // registers name the counter sets it can change at the next edge, whether or
  // not the lane turns out effective.
  wire [2*NUM_LANES-1:0] slot_valid_s3;
  wire [2*NUM_LANES*GIDX_W-1:0] slot_group_s3;
  wire [2*NUM_LANES*QIDX_W-1:0] slot_queue_s3;

  assign slot_valid_s3 = {adm_rel_valid_s3, adm_vrd_valid_s3};
  assign slot_group_s3 = {adm_rel_group_s3, adm_hovf_group_s3};
  assign slot_queue_s3 = {adm_rel_queue_s3, adm_drop_queue_s3};

  generate
    for (group = 0; group < NUM_GROUPS; group = group + 1) begin : g_group_set
      localparam [GIDX_W-1:0] GROUP_ID = group;

      wire [2*NUM_LANES-1:0] slot_hit;
      genvar slot;

      for (slot = 0; slot < 2 * NUM_LANES; slot = slot + 1) begin : g_slot
        assign slot_hit[slot] = slot_valid_s3[slot] &&
            (slot_group_s3[slot*GIDX_W+:GIDX_W] == GROUP_ID);
      end

      assign pwr_group_en[group] = force_on || (slot_hit != {2 * NUM_LANES{1'b0}});
    end

    for (queue = 0; queue < NUM_QUEUES; queue = queue + 1) begin : g_queue_set
      localparam [QIDX_W-1:0] QUEUE_ID = queue;

      wire [2*NUM_LANES-1:0] slot_hit;
      genvar slot;

      for (slot = 0; slot < 2 * NUM_LANES; slot = slot + 1) begin : g_slot
        assign slot_hit[slot] = slot_valid_s3[slot] &&
            (slot_queue_s3[slot*QIDX_W+:QIDX_W] == QUEUE_ID);
      end

      assign pwr_queue_en[queue] = force_on || (slot_hit != {2 * NUM_LANES{1'b0}});
    end
  endgenerate

  // a port total follows the sets of the port's own groups and queues
  genvar port;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port_total
      assign pwr_in_total_en[port] = (pwr_group_en[port*NUM_PRIOS+:NUM_PRIOS] != {NUM_PRIOS{1'b0}});
      assign pwr_out_total_en[port] =
          (pwr_queue_en[port*NUM_PRIOS+:NUM_PRIOS] != {NUM_PRIOS{1'b0}});
    end
  endgenerate

  assign pwr_pool_en = force_on || (slot_valid_s3 != {2 * NUM_LANES{1'b0}});

endmodule
