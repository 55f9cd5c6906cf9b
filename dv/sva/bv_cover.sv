module bv_top_cover (
    clk,
    rst_n,
    rst_core_n,
    stat_init_done,
    enq_valid,
    enq_ready,
    rel_valid,
    rel_ready,
    top_enq_valid_s0,
    top_enq_in_port_s0,
    top_enq_prio_s0,
    top_enq_out_port_s0,
    top_enq_queue_s0,
    top_rel_valid_s0,
    top_rel_in_port_s0,
    top_rel_prio_s0,
    top_rel_out_port_s0,
    top_rel_queue_s0,
    adm_vrd_valid_s3,
    adm_vrd_admit_s3,
    adm_vrd_reason_s3,
    adm_rel_valid_s3,
    adm_rel_error_s3,
    adm_rel_queue_s3,
    adm_rel_ewma_en_s3,
    ecn_rsp_valid_s5,
    ecn_rsp_mark_s5,
    csr_commit,
    cfg_shared_size,
    cfg_ewma_weight,
    cfg_qprof_alpha,
    acct_in_sh_use,
    acct_g_sh_use,
    acct_g_hr_use,
    pfc_xoff,
    pfc_valid,
    pfc_ready,
    pfc_class_en,
    pfc_quanta,
    psel,
    penable,
    pwrite,
    pstrb,
    pready,
    pslverr,
    irq
);

  parameter NUM_PORTS = 4;
  parameter NUM_PRIOS = 8;
  parameter NUM_CELLS = 16384;

  // shared include, most of its constants belong to other units
  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_widths.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NUM_LANES = 2;
  localparam STRB_W = APB_DATA_W / 8;

  input clk;
  input rst_n;
  input rst_core_n;
  input stat_init_done;
  input [NUM_LANES-1:0] enq_valid;
  input [NUM_LANES-1:0] enq_ready;
  input [NUM_LANES-1:0] rel_valid;
  input [NUM_LANES-1:0] rel_ready;
  input [NUM_LANES-1:0] top_enq_valid_s0;
  input [NUM_LANES*PORT_W-1:0] top_enq_in_port_s0;
  input [NUM_LANES*PRIO_W-1:0] top_enq_prio_s0;
  input [NUM_LANES*PORT_W-1:0] top_enq_out_port_s0;
  input [NUM_LANES*PRIO_W-1:0] top_enq_queue_s0;
  input [NUM_LANES-1:0] top_rel_valid_s0;
  input [NUM_LANES*PORT_W-1:0] top_rel_in_port_s0;
  input [NUM_LANES*PRIO_W-1:0] top_rel_prio_s0;
  input [NUM_LANES*PORT_W-1:0] top_rel_out_port_s0;
  input [NUM_LANES*PRIO_W-1:0] top_rel_queue_s0;
  input [NUM_LANES-1:0] adm_vrd_valid_s3;
  input [NUM_LANES-1:0] adm_vrd_admit_s3;
  input [NUM_LANES*REASON_W-1:0] adm_vrd_reason_s3;
  input [NUM_LANES-1:0] adm_rel_valid_s3;
  input [NUM_LANES*RERR_W-1:0] adm_rel_error_s3;
  input [NUM_LANES*QIDX_W-1:0] adm_rel_queue_s3;
  input [NUM_LANES-1:0] adm_rel_ewma_en_s3;
  input [NUM_LANES-1:0] ecn_rsp_valid_s5;
  input [NUM_LANES-1:0] ecn_rsp_mark_s5;
  input csr_commit;
  input [CNT_W-1:0] cfg_shared_size;
  input [EWMA_WEIGHT_W-1:0] cfg_ewma_weight;
  input [NUM_QPROF*ALPHA_W-1:0] cfg_qprof_alpha;
  input [CNT_W-1:0] acct_in_sh_use;
  input [NUM_GROUPS*CNT_W-1:0] acct_g_sh_use;
  input [NUM_GROUPS*CNT_W-1:0] acct_g_hr_use;
  input [NUM_GROUPS-1:0] pfc_xoff;
  input [NUM_PORTS-1:0] pfc_valid;
  input [NUM_PORTS-1:0] pfc_ready;
  input [NUM_PORTS*PFC_CLASSES-1:0] pfc_class_en;
  input [NUM_PORTS*PFC_CLASSES*QUANTA_W-1:0] pfc_quanta;
  input psel;
  input penable;
  input pwrite;
  input [STRB_W-1:0] pstrb;
  input pready;
  input pslverr;
  input irq;

  // flops start random in simulation, so nothing counts before the first reset
  reg reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // batch shapes at S0
  wire enq_one_group;
  wire enq_one_queue;
  wire rel_one_group;
  wire rel_one_queue;
  wire enq_rel_one_group;
  wire enq_rel_one_queue;

  assign enq_one_group = top_enq_valid_s0 == 2'b11 &&
      top_enq_in_port_s0[0+:PORT_W] == top_enq_in_port_s0[PORT_W+:PORT_W] &&
      top_enq_prio_s0[0+:PRIO_W] == top_enq_prio_s0[PRIO_W+:PRIO_W];
  assign enq_one_queue = top_enq_valid_s0 == 2'b11 &&
      top_enq_out_port_s0[0+:PORT_W] == top_enq_out_port_s0[PORT_W+:PORT_W] &&
      top_enq_queue_s0[0+:PRIO_W] == top_enq_queue_s0[PRIO_W+:PRIO_W];
  assign rel_one_group = top_rel_valid_s0 == 2'b11 &&
      top_rel_in_port_s0[0+:PORT_W] == top_rel_in_port_s0[PORT_W+:PORT_W] &&
      top_rel_prio_s0[0+:PRIO_W] == top_rel_prio_s0[PRIO_W+:PRIO_W];
  assign rel_one_queue = top_rel_valid_s0 == 2'b11 &&
      top_rel_out_port_s0[0+:PORT_W] == top_rel_out_port_s0[PORT_W+:PORT_W] &&
      top_rel_queue_s0[0+:PRIO_W] == top_rel_queue_s0[PRIO_W+:PRIO_W];
  assign enq_rel_one_group = top_enq_valid_s0[0] && top_rel_valid_s0[0] &&
      top_enq_in_port_s0[0+:PORT_W] == top_rel_in_port_s0[0+:PORT_W] &&
      top_enq_prio_s0[0+:PRIO_W] == top_rel_prio_s0[0+:PRIO_W];
  assign enq_rel_one_queue = top_enq_valid_s0[0] && top_rel_valid_s0[0] &&
      top_enq_out_port_s0[0+:PORT_W] == top_rel_out_port_s0[0+:PORT_W] &&
      top_enq_queue_s0[0+:PRIO_W] == top_rel_queue_s0[0+:PRIO_W];

  c_enq_one_group :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) enq_one_group);

  c_rel_one_queue :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) rel_one_queue);

  c_enq_rel_one_group :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) enq_rel_one_group);

  c_four_ops_one_flow :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      enq_one_group && enq_one_queue && rel_one_group && rel_one_queue &&
      enq_rel_one_group && enq_rel_one_queue);

  // lane 1 behind lane 0 of the same group, verdicts three cycles later
  wire [REASON_W-1:0] reason_0_s3;
  wire [REASON_W-1:0] reason_1_s3;

  assign reason_0_s3 = adm_vrd_reason_s3[0+:REASON_W];
  assign reason_1_s3 = adm_vrd_reason_s3[REASON_W+:REASON_W];

  c_lane1_drop_behind_admit :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      enq_one_group ##3 adm_vrd_valid_s3 == 2'b11 && adm_vrd_admit_s3 == 2'b01 &&
      reason_1_s3 != RSN_MALFORMED);

  c_lane1_admit_behind_drop :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      enq_one_group ##3 adm_vrd_valid_s3 == 2'b11 && adm_vrd_admit_s3 == 2'b10 &&
      reason_0_s3 != RSN_MALFORMED);

  // verdict reasons and release errors on either lane
  wire [NUM_LANES-1:0] drop_thresh;
  wire [NUM_LANES-1:0] drop_pool;
  wire [NUM_LANES-1:0] drop_hdrm;
  wire [NUM_LANES-1:0] enq_malformed;
  wire [NUM_LANES-1:0] rel_count;
  wire [NUM_LANES-1:0] rel_malformed;

  genvar lane;
  generate
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_lane
      wire [REASON_W-1:0] reason;
      wire [RERR_W-1:0] error;

      assign reason = adm_vrd_reason_s3[lane*REASON_W+:REASON_W];
      assign error = adm_rel_error_s3[lane*RERR_W+:RERR_W];
      assign drop_thresh[lane] = adm_vrd_valid_s3[lane] && reason == RSN_DROP_THRESH;
      assign drop_pool[lane] = adm_vrd_valid_s3[lane] && reason == RSN_DROP_POOL;
      assign drop_hdrm[lane] = adm_vrd_valid_s3[lane] && reason == RSN_DROP_HDRM;
      assign enq_malformed[lane] = adm_vrd_valid_s3[lane] && reason == RSN_MALFORMED;
      assign rel_count[lane] = adm_rel_valid_s3[lane] && error == RERR_COUNT;
      assign rel_malformed[lane] = adm_rel_valid_s3[lane] && error == RERR_MALFORMED;
    end
  endgenerate

  c_drop_thresh :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) |drop_thresh);

  c_drop_pool :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) |drop_pool);

  c_drop_hdrm :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) |drop_hdrm);

  c_enq_malformed :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) |enq_malformed);

  c_rel_count :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) |rel_count);

  c_rel_malformed :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) |rel_malformed);

  c_mark_both_lanes :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ecn_rsp_valid_s5 == 2'b11 && ecn_rsp_mark_s5 == 2'b11);

  // two releases of one queue meeting in the average
  c_ewma_two_releases :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      adm_rel_valid_s3 == 2'b11 && adm_rel_ewma_en_s3 == 2'b11 &&
      adm_rel_error_s3 == {NUM_LANES{RERR_NONE}} &&
      adm_rel_queue_s3[0+:QIDX_W] == adm_rel_queue_s3[QIDX_W+:QIDX_W]);

  // history in plain registers, as $past of a generate-loop net is not reliable in Verilator
  reg [EWMA_WEIGHT_W-1:0] weight_prev;
  reg [NUM_QPROF*ALPHA_W-1:0] qprof_alpha_prev;
  reg [NUM_GROUPS*CNT_W-1:0] g_sh_use_prev;
  reg [NUM_GROUPS*CNT_W-1:0] g_hr_use_prev;
  reg [NUM_GROUPS-1:0] xoff_prev;
  reg [NUM_PORTS-1:0] stalled_prev;
  reg [NUM_PORTS*PFC_CLASSES-1:0] class_en_prev;
  reg [NUM_PORTS*PFC_CLASSES*QUANTA_W-1:0] quanta_prev;
  reg irq_prev;

  always @(posedge clk) begin
    weight_prev <= cfg_ewma_weight;
    qprof_alpha_prev <= cfg_qprof_alpha;
    g_sh_use_prev <= acct_g_sh_use;
    g_hr_use_prev <= acct_g_hr_use;
    xoff_prev <= pfc_xoff;
    stalled_prev <= pfc_valid & ~pfc_ready;
    class_en_prev <= pfc_class_en;
    quanta_prev <= pfc_quanta;
    irq_prev <= irq;
  end

  // commits
  c_commit_meets_enqueues :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      csr_commit && top_enq_valid_s0 == 2'b11);

  c_shared_pool_cut :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      csr_commit && cfg_shared_size < acct_in_sh_use);

  c_weight_change :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      csr_commit && cfg_ewma_weight != weight_prev);

  wire [NUM_QPROF-1:0] alpha_lowered;

  genvar profile;
  generate
    for (profile = 0; profile < NUM_QPROF; profile = profile + 1) begin : g_qprof
      assign alpha_lowered[profile] = cfg_qprof_alpha[profile*ALPHA_W+:ALPHA_W] <
          qprof_alpha_prev[profile*ALPHA_W+:ALPHA_W];
    end
  endgenerate

  c_alpha_lowered :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) csr_commit && |alpha_lowered);

  // headroom and shared returned in one cycle
  wire [NUM_GROUPS-1:0] hdrm_and_shared_returned;

  genvar group;
  generate
    for (group = 0; group < NUM_GROUPS; group = group + 1) begin : g_group
      assign hdrm_and_shared_returned[group] =
          acct_g_hr_use[group*CNT_W+:CNT_W] < g_hr_use_prev[group*CNT_W+:CNT_W] &&
          acct_g_sh_use[group*CNT_W+:CNT_W] < g_sh_use_prev[group*CNT_W+:CNT_W];
    end
  endgenerate

  c_return_hdrm_and_shared :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) |hdrm_and_shared_returned);

  // pfc
  c_xoff_set :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) |(pfc_xoff & ~xoff_prev));

  c_xoff_cleared :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) |(~pfc_xoff & xoff_prev));

  wire [NUM_PORTS-1:0] changed_stalled;

  genvar port;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
      assign changed_stalled[port] = stalled_prev[port] && pfc_valid[port] && (
          pfc_class_en[port*PFC_CLASSES+:PFC_CLASSES] != class_en_prev[port*PFC_CLASSES+:PFC_CLASSES] ||
          pfc_quanta[port*PFC_CLASSES*QUANTA_W+:PFC_CLASSES*QUANTA_W] !=
          quanta_prev[port*PFC_CLASSES*QUANTA_W+:PFC_CLASSES*QUANTA_W]);
    end
  endgenerate

  c_pfc_change_stalled :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) |changed_stalled);

  // request backpressure once the statistics bank is cleared
  c_enq_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      stat_init_done && |(enq_valid & ~enq_ready));

  c_rel_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      stat_init_done && |(rel_valid & ~rel_ready));

  // apb
  c_apb_wait :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) psel && penable && !pready);

  c_apb_error :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) psel && penable && pready && pslverr);

  c_apb_partial_strobe :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      psel && penable && pready && pwrite && pstrb != {STRB_W{1'b0}} && pstrb != {STRB_W{1'b1}});

  c_irq :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) irq && !irq_prev);

  // reset asserted with every request lane valid, counted on the free clock
  c_reset_under_load :
  cover property (@(posedge clk) reset_seen && !rst_core_n && enq_valid == 2'b11 && rel_valid == 2'b11);

  c_apb_over_reset :
  cover property (@(posedge clk) reset_seen && !rst_core_n && psel);

endmodule

module bv_curve_cover (
    clk,
    curve_eval_s3,
    curve_sel_s3,
    curve_depth_s3,
    batch_curve_k,
    knee_reached,
    seg_start,
    curve_eval_s4,
    prob_sum
);

  parameter NUM_PORTS = 4;
  parameter NUM_PRIOS = 8;
  parameter NUM_CELLS = 16384;

  // shared include, most of its constants belong to other units
  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_widths.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NUM_KNEES = NUM_SEGS + 1;
  localparam SET_K_W = NUM_KNEES * CNT_W;
  localparam SHIFT_MAX = (1 << SLOPE_SHIFT_W) - 1;
  localparam SUM_W = CNT_W + SHIFT_MAX + 2;
  localparam [PROB_W-1:0] PROB_FULL = {PROB_W{1'b1}};

  input clk;
  input curve_eval_s3;
  input [CURVE_SEL_W-1:0] curve_sel_s3;
  input [CNT_W-1:0] curve_depth_s3;
  input [NUM_CURVES*SET_K_W-1:0] batch_curve_k;
  input [NUM_KNEES-1:0] knee_reached;
  input [PROB_W-1:0] seg_start;
  input curve_eval_s4;
  input [SUM_W-1:0] prob_sum;

  // the unit has no reset, so the first edges, which may come before reset, are skipped
  localparam AGE_W = 3;
  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};

  reg [AGE_W-1:0] age;
  wire settled;

  initial age = {AGE_W{1'b0}};

  always @(posedge clk) begin
    if (age != AGE_MAX) begin
      age <= age + 1'b1;
    end
  end

  assign settled = age == AGE_MAX;

  wire [SET_K_W-1:0] knee;
  wire within_curve;

  assign knee = batch_curve_k[curve_sel_s3*SET_K_W+:SET_K_W];
  assign within_curve = knee_reached[0] && !knee_reached[NUM_SEGS];

  // the curve is a step, and a release sits exactly on it
  c_step_at_knee :
  cover property (@(posedge clk)
      settled && curve_eval_s3 && knee[0+:CNT_W] == knee[NUM_SEGS*CNT_W+:CNT_W] &&
      curve_depth_s3 == knee[0+:CNT_W]);

  // a segment that starts at full probability, and a slope that saturates to it
  c_segment_starts_full :
  cover property (@(posedge clk) settled && curve_eval_s3 && within_curve && seg_start == PROB_FULL);

  c_slope_saturates :
  cover property (@(posedge clk) settled && curve_eval_s4 && |prob_sum[SUM_W-1:PROB_W]);

endmodule

bind bv_top bv_top_cover #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_PRIOS(NUM_PRIOS),
    .NUM_CELLS(NUM_CELLS)
) u_bv_top_cover (
    .clk(clk_core),
    .rst_n(rst_n),
    .rst_core_n(rst_core_n),
    .stat_init_done(stat_init_done),
    .enq_valid(enq_valid),
    .enq_ready(lanes_enq_ready),
    .rel_valid(rel_valid),
    .rel_ready(lanes_rel_ready),
    .top_enq_valid_s0(lanes_enq_valid_s0),
    .top_enq_in_port_s0(lanes_enq_in_port_s0),
    .top_enq_prio_s0(lanes_enq_prio_s0),
    .top_enq_out_port_s0(lanes_enq_out_port_s0),
    .top_enq_queue_s0(lanes_enq_queue_s0),
    .top_rel_valid_s0(lanes_rel_valid_s0),
    .top_rel_in_port_s0(lanes_rel_in_port_s0),
    .top_rel_prio_s0(lanes_rel_prio_s0),
    .top_rel_out_port_s0(lanes_rel_out_port_s0),
    .top_rel_queue_s0(lanes_rel_queue_s0),
    .adm_vrd_valid_s3(adm_vrd_valid_s3),
    .adm_vrd_admit_s3(adm_vrd_admit_s3),
    .adm_vrd_reason_s3(adm_vrd_reason_s3),
    .adm_rel_valid_s3(adm_rel_valid_s3),
    .adm_rel_error_s3(adm_rel_error_s3),
    .adm_rel_queue_s3(adm_rel_queue_s3),
    .adm_rel_ewma_en_s3(adm_rel_ewma_en_s3),
    .ecn_rsp_valid_s5(ecn_rsp_valid_s5),
    .ecn_rsp_mark_s5(ecn_rsp_mark_s5),
    .csr_commit(csr_commit),
    .cfg_shared_size(cfg_shared_size),
    .cfg_ewma_weight(cfg_ewma_weight),
    .cfg_qprof_alpha(cfg_qprof_alpha),
    .acct_in_sh_use(acct_in_sh_use),
    .acct_g_sh_use(acct_g_sh_use),
    .acct_g_hr_use(acct_g_hr_use),
    .pfc_xoff(pfc_xoff),
    .pfc_valid(pfc_valid),
    .pfc_ready(pfc_ready),
    .pfc_class_en(pfc_class_en),
    .pfc_quanta(pfc_quanta),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .pstrb(pstrb),
    .pready(pready),
    .pslverr(pslverr),
    .irq(irq)
);

bind bv_ecn_curve bv_curve_cover #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_PRIOS(NUM_PRIOS),
    .NUM_CELLS(NUM_CELLS)
) u_bv_curve_cover (
    .clk(clk),
    .curve_eval_s3(curve_eval_s3),
    .curve_sel_s3(curve_sel_s3),
    .curve_depth_s3(curve_depth_s3),
    .batch_curve_k(batch_curve_k),
    .knee_reached(knee_reached),
    .seg_start(seg_start),
    .curve_eval_s4(curve_eval_s4),
    .prob_sum(prob_sum)
);
