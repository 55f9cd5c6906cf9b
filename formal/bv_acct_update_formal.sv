module bv_acct_update_formal (
    clk,
    rst_n,
    cfg_shared_size,
    cfg_hdrm_size,
    cfg_gprof_reserve,
    cfg_gprof_hdrm_limit,
    cfg_gprof_lossless,
    cfg_qprof_reserve,
    cfg_gsel,
    cfg_qsel,
    top_enq_valid_s0,
    top_rel_valid_s0,
    adm_enq_grp_s0,
    adm_enq_que_s0,
    adm_rel_grp_s0,
    adm_rel_que_s0,
    adm_enq_grp_s1,
    adm_enq_que_s1,
    adm_rel_grp_s1,
    adm_rel_que_s1,
    adm_rel_valid_s1,
    adm_enq_que_s2,
    adm_rel_que_s2,
    adm_enq_len_s2,
    adm_rel_len_s2,
    adm_rel_valid_s2,
    adm_enq_eff_s2,
    adm_rel_eff_s2,
    adm_enq_eff_s3,
    adm_enq_grp_s3,
    adm_enq_que_s3,
    adm_enq_in_port_s3,
    adm_enq_out_port_s3,
    adm_enq_len_s3,
    adm_enq_gr_s3,
    adm_enq_gs_s3,
    adm_enq_gh_s3,
    adm_enq_qr_s3,
    adm_enq_qs_s3,
    adm_rel_eff_s3,
    adm_rel_grp_s3,
    adm_rel_que_s3,
    adm_rel_in_port_s3,
    adm_rel_out_port_s3,
    adm_rel_len_s3,
    adm_rel_gr_s3,
    adm_rel_gs_s3,
    adm_rel_gh_s3,
    adm_rel_qr_s3,
    adm_rel_qs_s3
);

  localparam NUM_PORTS = 2;
  localparam NUM_PRIOS = 2;
  localparam NUM_CELLS = 32;

  // property checked by this task, one of P_* below, and the counter kind of P_MATCH_NEXT
  parameter CHECK = 0;
  parameter KIND = 0;

  // Properties of the next state (*_NEXT) are proven from the same properties of the current
  // state, in one cycle. Every shadow loads its next value in every cycle, and the task
  // P_REGS shows that every counter loads the value the harness computes for it, so a
  // property proven of the next state holds of the state one cycle later. P_INIT shows the
  // properties of the first state.
  localparam P_MATCH_NEXT = 0;
  localparam P_VIEWS_NEXT = 1;
  localparam P_IN_TOTALS_NEXT = 2;
  localparam P_OUT_TOTALS_NEXT = 3;
  localparam P_PORTS_NEXT = 4;
  localparam P_POOLS_NEXT = 5;
  localparam P_BOUNDED_NEXT = 6;
  localparam P_TOTAL_NEXT = 7;
  localparam P_ROUTE = 8;
  localparam P_CHARGES_LIMITED = 9;
  localparam P_RULE_COVERS_NEXT = 10;
  localparam P_NEXT_WITHIN = 11;
  localparam P_REGS = 12;
  localparam P_INIT = 13;
  localparam NUM_PROPS = 14;

  // a cover task, to show that the assumptions leave full buffers and full batches reachable
  localparam P_REACH = NUM_PROPS;

  // properties of the current state a task may assume
  localparam S_MATCH = 0;
  localparam S_VIEWS = 1;
  localparam S_IN_TOTALS = 2;
  localparam S_OUT_TOTALS = 3;
  localparam S_PORTS = 4;
  localparam S_POOLS = 5;
  localparam S_BOUNDED = 6;
  localparam S_TOTAL = 7;
  localparam NUM_STATE = 8;

  // assumptions on the inputs
  localparam E_SPLIT = 0;
  localparam E_COVERED = 1;
  localparam E_FITS = 2;
  localparam E_RULE = 3;
  localparam E_SLOTS = 4;

  function automatic [4:0] env_uses;
    input integer prop;
    begin
      case (prop)
        P_MATCH_NEXT: env_uses = 5'b1 << E_SLOTS;
        P_ROUTE: env_uses = 5'b1 << E_SPLIT;
        P_CHARGES_LIMITED: env_uses = (5'b1 << E_FITS) | (5'b1 << E_COVERED);
        P_TOTAL_NEXT: env_uses = 5'b1 << E_RULE;
        P_BOUNDED_NEXT: env_uses = 5'b1 << E_COVERED;
        P_REACH: env_uses = 5'b11111;
        default: env_uses = 5'b0;
      endcase
    end
  endfunction

  function automatic [NUM_STATE-1:0] state_uses;
    input integer prop;
    begin
      case (prop)
        P_MATCH_NEXT: state_uses = (1 << S_MATCH) | (1 << S_BOUNDED);
        P_VIEWS_NEXT: state_uses = 1 << S_VIEWS;
        P_IN_TOTALS_NEXT: state_uses = 1 << S_IN_TOTALS;
        P_OUT_TOTALS_NEXT: state_uses = 1 << S_OUT_TOTALS;
        P_PORTS_NEXT: state_uses = 1 << S_PORTS;
        P_POOLS_NEXT: state_uses = 1 << S_POOLS;
        P_BOUNDED_NEXT: state_uses = (1 << S_MATCH) | (1 << S_BOUNDED);
        P_TOTAL_NEXT: state_uses = 1 << S_BOUNDED;
        P_CHARGES_LIMITED: state_uses = (1 << S_MATCH) | (1 << S_BOUNDED) | (1 << S_POOLS);
        P_RULE_COVERS_NEXT: state_uses = 1 << S_BOUNDED;
        P_NEXT_WITHIN: state_uses = (1 << S_MATCH) | (1 << S_BOUNDED);
        P_REACH: state_uses = {NUM_STATE{1'b1}};
        default: state_uses = {NUM_STATE{1'b0}};
      endcase
    end
  endfunction

  // properties of this cycle a task may assume, each of a lower rank than its own
  function automatic [NUM_PROPS-1:0] now_uses;
    input integer prop;
    begin
      case (prop)
        P_MATCH_NEXT: now_uses = 1 << P_BOUNDED_NEXT;
        P_CHARGES_LIMITED: now_uses = 1 << P_POOLS_NEXT;
        P_VIEWS_NEXT: now_uses = 1 << P_ROUTE;
        P_IN_TOTALS_NEXT: now_uses = 1 << P_ROUTE;
        P_OUT_TOTALS_NEXT: now_uses = 1 << P_ROUTE;
        P_PORTS_NEXT: now_uses = 1 << P_ROUTE;
        P_POOLS_NEXT: now_uses = 1 << P_ROUTE;
        P_TOTAL_NEXT: now_uses = (1 << P_RULE_COVERS_NEXT) | (1 << P_POOLS_NEXT);
        P_BOUNDED_NEXT:
        now_uses = (1 << P_TOTAL_NEXT) | (1 << P_VIEWS_NEXT) | (1 << P_IN_TOTALS_NEXT) |
            (1 << P_OUT_TOTALS_NEXT) | (1 << P_PORTS_NEXT) | (1 << P_POOLS_NEXT);
        P_RULE_COVERS_NEXT: now_uses = 1 << P_CHARGES_LIMITED;
        P_NEXT_WITHIN: now_uses = 1 << P_BOUNDED_NEXT;
        default: now_uses = {NUM_PROPS{1'b0}};
      endcase
    end
  endfunction

  function automatic integer rank;
    input integer prop;
    begin
      case (prop)
        P_VIEWS_NEXT, P_IN_TOTALS_NEXT, P_OUT_TOTALS_NEXT, P_PORTS_NEXT, P_POOLS_NEXT: rank = 1;
        P_CHARGES_LIMITED: rank = 2;
        P_RULE_COVERS_NEXT: rank = 3;
        P_TOTAL_NEXT: rank = 4;
        P_BOUNDED_NEXT: rank = 5;
        P_NEXT_WITHIN: rank = 6;
        P_MATCH_NEXT: rank = 6;
        default: rank = 0;
      endcase
    end
  endfunction

  localparam [4:0] ENV = env_uses(CHECK);
  localparam [NUM_STATE-1:0] STATE = state_uses(CHECK);
  localparam [NUM_PROPS-1:0] NOW = now_uses(CHECK);

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_widths.vh"
  /* verilator lint_on UNUSEDPARAM */

  // sums of every counter fit without wrapping
  localparam SUM_W = CNT_W + 6;
  localparam [SUM_W-1:0] CELLS = NUM_CELLS;

  // a batch in S3 read its configuration this many cycles ago
  localparam CFG_LAG = 3;

  input wire clk;
  input wire rst_n;
  input wire [CNT_W-1:0] cfg_shared_size;
  input wire [CNT_W-1:0] cfg_hdrm_size;
  input wire [NUM_GPROF*CNT_W-1:0] cfg_gprof_reserve;
  input wire [NUM_GPROF*CNT_W-1:0] cfg_gprof_hdrm_limit;
  input wire [NUM_GPROF-1:0] cfg_gprof_lossless;
  input wire [NUM_QPROF*CNT_W-1:0] cfg_qprof_reserve;
  input wire [NUM_GROUPS*PROF_SEL_W-1:0] cfg_gsel;
  input wire [NUM_QUEUES*PROF_SEL_W-1:0] cfg_qsel;
  input wire [2-1:0] top_enq_valid_s0;
  input wire [2-1:0] top_rel_valid_s0;
  input wire [2*GIDX_W-1:0] adm_enq_grp_s0;
  input wire [2*QIDX_W-1:0] adm_enq_que_s0;
  input wire [2*GIDX_W-1:0] adm_rel_grp_s0;
  input wire [2*QIDX_W-1:0] adm_rel_que_s0;
  input wire [2*GIDX_W-1:0] adm_enq_grp_s1;
  input wire [2*QIDX_W-1:0] adm_enq_que_s1;
  input wire [2*GIDX_W-1:0] adm_rel_grp_s1;
  input wire [2*QIDX_W-1:0] adm_rel_que_s1;
  input wire [2-1:0] adm_rel_valid_s1;
  input wire [2*QIDX_W-1:0] adm_enq_que_s2;
  input wire [2*QIDX_W-1:0] adm_rel_que_s2;
  input wire [2*LEN_W-1:0] adm_enq_len_s2;
  input wire [2*LEN_W-1:0] adm_rel_len_s2;
  input wire [2-1:0] adm_rel_valid_s2;
  input wire [2-1:0] adm_enq_eff_s2;
  input wire [2-1:0] adm_rel_eff_s2;
  input wire [2-1:0] adm_enq_eff_s3;
  input wire [2*GIDX_W-1:0] adm_enq_grp_s3;
  input wire [2*QIDX_W-1:0] adm_enq_que_s3;
  input wire [2*PIDX_W-1:0] adm_enq_in_port_s3;
  input wire [2*PIDX_W-1:0] adm_enq_out_port_s3;
  input wire [2*LEN_W-1:0] adm_enq_len_s3;
  input wire [2*LEN_W-1:0] adm_enq_gr_s3;
  input wire [2*LEN_W-1:0] adm_enq_gs_s3;
  input wire [2*LEN_W-1:0] adm_enq_gh_s3;
  input wire [2*LEN_W-1:0] adm_enq_qr_s3;
  input wire [2*LEN_W-1:0] adm_enq_qs_s3;
  input wire [2-1:0] adm_rel_eff_s3;
  input wire [2*GIDX_W-1:0] adm_rel_grp_s3;
  input wire [2*QIDX_W-1:0] adm_rel_que_s3;
  input wire [2*PIDX_W-1:0] adm_rel_in_port_s3;
  input wire [2*PIDX_W-1:0] adm_rel_out_port_s3;
  input wire [2*LEN_W-1:0] adm_rel_len_s3;
  input wire [2*LEN_W-1:0] adm_rel_gr_s3;
  input wire [2*LEN_W-1:0] adm_rel_gs_s3;
  input wire [2*LEN_W-1:0] adm_rel_gh_s3;
  input wire [2*LEN_W-1:0] adm_rel_qr_s3;
  input wire [2*LEN_W-1:0] adm_rel_qs_s3;

  wire [NUM_GROUPS*CNT_W-1:0] acct_g_res_use;
  wire [NUM_GROUPS*CNT_W-1:0] acct_g_sh_use;
  wire [NUM_GROUPS*CNT_W-1:0] acct_g_hr_use;
  wire [NUM_QUEUES*CNT_W-1:0] acct_q_res_use;
  wire [NUM_QUEUES*CNT_W-1:0] acct_q_sh_use;
  wire [NUM_PORTS*CNT_W-1:0] acct_in_total;
  wire [NUM_PORTS*CNT_W-1:0] acct_out_total;
  wire [CNT_W-1:0] acct_in_sh_use;
  wire [CNT_W-1:0] acct_out_sh_use;
  wire [CNT_W-1:0] acct_hr_use;

  bv_acct #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PRIOS(NUM_PRIOS),
      .NUM_CELLS(NUM_CELLS)
  ) u_acct (
      .clk                  (clk),
      .rst_n                (rst_n),
      .top_enq_valid_s0     (top_enq_valid_s0),
      .top_rel_valid_s0     (top_rel_valid_s0),
      .adm_enq_grp_s0       (adm_enq_grp_s0),
      .adm_enq_que_s0       (adm_enq_que_s0),
      .adm_rel_grp_s0       (adm_rel_grp_s0),
      .adm_rel_que_s0       (adm_rel_que_s0),
      .adm_enq_grp_s1       (adm_enq_grp_s1),
      .adm_enq_que_s1       (adm_enq_que_s1),
      .adm_rel_grp_s1       (adm_rel_grp_s1),
      .adm_rel_que_s1       (adm_rel_que_s1),
      .adm_rel_valid_s1     (adm_rel_valid_s1),
      .adm_enq_que_s2       (adm_enq_que_s2),
      .adm_rel_que_s2       (adm_rel_que_s2),
      .adm_enq_len_s2       (adm_enq_len_s2),
      .adm_rel_len_s2       (adm_rel_len_s2),
      .adm_rel_valid_s2     (adm_rel_valid_s2),
      .adm_enq_eff_s2       (adm_enq_eff_s2),
      .adm_rel_eff_s2       (adm_rel_eff_s2),
      .adm_enq_eff_s3       (adm_enq_eff_s3),
      .adm_enq_grp_s3       (adm_enq_grp_s3),
      .adm_enq_que_s3       (adm_enq_que_s3),
      .adm_enq_in_port_s3   (adm_enq_in_port_s3),
      .adm_enq_out_port_s3  (adm_enq_out_port_s3),
      .adm_enq_len_s3       (adm_enq_len_s3),
      .adm_enq_gr_s3        (adm_enq_gr_s3),
      .adm_enq_gs_s3        (adm_enq_gs_s3),
      .adm_enq_gh_s3        (adm_enq_gh_s3),
      .adm_enq_qr_s3        (adm_enq_qr_s3),
      .adm_enq_qs_s3        (adm_enq_qs_s3),
      .adm_rel_eff_s3       (adm_rel_eff_s3),
      .adm_rel_grp_s3       (adm_rel_grp_s3),
      .adm_rel_que_s3       (adm_rel_que_s3),
      .adm_rel_in_port_s3   (adm_rel_in_port_s3),
      .adm_rel_out_port_s3  (adm_rel_out_port_s3),
      .adm_rel_len_s3       (adm_rel_len_s3),
      .adm_rel_gr_s3        (adm_rel_gr_s3),
      .adm_rel_gs_s3        (adm_rel_gs_s3),
      .adm_rel_gh_s3        (adm_rel_gh_s3),
      .adm_rel_qr_s3        (adm_rel_qr_s3),
      .adm_rel_qs_s3        (adm_rel_qs_s3),
      .acct_pool_us_s0      (),
      .acct_pool_uh_s0      (),
      .acct_enq_gr_s1       (),
      .acct_enq_gs_s1       (),
      .acct_enq_gh_s1       (),
      .acct_enq_qr_s1       (),
      .acct_enq_qs_s1       (),
      .acct_rel_gr_s1       (),
      .acct_rel_gs_s1       (),
      .acct_rel_gh_s1       (),
      .acct_rel_qr_s1       (),
      .acct_rel_qs_s1       (),
      .acct_g_res_use       (acct_g_res_use),
      .acct_g_sh_use        (acct_g_sh_use),
      .acct_g_hr_use        (acct_g_hr_use),
      .acct_q_res_use       (acct_q_res_use),
      .acct_q_sh_use        (acct_q_sh_use),
      .acct_in_total        (acct_in_total),
      .acct_out_total       (acct_out_total),
      .acct_in_sh_use       (acct_in_sh_use),
      .acct_out_sh_use      (acct_out_sh_use),
      .acct_hr_use          (acct_hr_use),
      .acct_rel_depth_s3    (),
      .acct_rel_depth_end_s3()
  );

  // the slot totals are cut and replaced by their proven contract where the counters are followed
  generate
    if (ENV[E_SLOTS]) begin : g_slots
      bv_acct_slot_contract #(
          .NUM_PORTS(NUM_PORTS),
          .NUM_PRIOS(NUM_PRIOS),
          .NUM_CELLS(NUM_CELLS),
          .ASSUME   (1)
      ) u_slot_contract (
          .adm_enq_eff_s3     (adm_enq_eff_s3),
          .adm_enq_grp_s3     (adm_enq_grp_s3),
          .adm_enq_que_s3     (adm_enq_que_s3),
          .adm_enq_in_port_s3 (adm_enq_in_port_s3),
          .adm_enq_out_port_s3(adm_enq_out_port_s3),
          .adm_enq_len_s3     (adm_enq_len_s3),
          .adm_enq_gr_s3      (adm_enq_gr_s3),
          .adm_enq_gs_s3      (adm_enq_gs_s3),
          .adm_enq_gh_s3      (adm_enq_gh_s3),
          .adm_enq_qr_s3      (adm_enq_qr_s3),
          .adm_enq_qs_s3      (adm_enq_qs_s3),
          .adm_rel_eff_s3     (adm_rel_eff_s3),
          .adm_rel_grp_s3     (adm_rel_grp_s3),
          .adm_rel_que_s3     (adm_rel_que_s3),
          .adm_rel_in_port_s3 (adm_rel_in_port_s3),
          .adm_rel_out_port_s3(adm_rel_out_port_s3),
          .adm_rel_len_s3     (adm_rel_len_s3),
          .adm_rel_gr_s3      (adm_rel_gr_s3),
          .adm_rel_gs_s3      (adm_rel_gs_s3),
          .adm_rel_gh_s3      (adm_rel_gh_s3),
          .adm_rel_qr_s3      (adm_rel_qr_s3),
          .adm_rel_qs_s3      (adm_rel_qs_s3),
          .gr_total           (u_acct.gr_total),
          .gs_total           (u_acct.gs_total),
          .gh_total           (u_acct.gh_total),
          .qr_total           (u_acct.qr_total),
          .qs_total           (u_acct.qs_total),
          .in_total           (u_acct.in_total),
          .out_total          (u_acct.out_total)
      );
    end
  endgenerate

  // contract of the batch in S3, given by the admission pipeline
  wire batch_split;
  wire returns_covered;
  wire next_within;

  bv_acct_update_contract #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PRIOS(NUM_PRIOS),
      .NUM_CELLS(NUM_CELLS)
  ) u_update_contract (
      .adm_enq_eff_s3     (adm_enq_eff_s3),
      .adm_enq_grp_s3     (adm_enq_grp_s3),
      .adm_enq_que_s3     (adm_enq_que_s3),
      .adm_enq_in_port_s3 (adm_enq_in_port_s3),
      .adm_enq_out_port_s3(adm_enq_out_port_s3),
      .adm_enq_len_s3     (adm_enq_len_s3),
      .adm_enq_gr_s3      (adm_enq_gr_s3),
      .adm_enq_gs_s3      (adm_enq_gs_s3),
      .adm_enq_gh_s3      (adm_enq_gh_s3),
      .adm_enq_qr_s3      (adm_enq_qr_s3),
      .adm_enq_qs_s3      (adm_enq_qs_s3),
      .adm_rel_eff_s3     (adm_rel_eff_s3),
      .adm_rel_grp_s3     (adm_rel_grp_s3),
      .adm_rel_que_s3     (adm_rel_que_s3),
      .adm_rel_in_port_s3 (adm_rel_in_port_s3),
      .adm_rel_out_port_s3(adm_rel_out_port_s3),
      .adm_rel_len_s3     (adm_rel_len_s3),
      .adm_rel_gr_s3      (adm_rel_gr_s3),
      .adm_rel_gs_s3      (adm_rel_gs_s3),
      .adm_rel_gh_s3      (adm_rel_gh_s3),
      .adm_rel_qr_s3      (adm_rel_qr_s3),
      .adm_rel_qs_s3      (adm_rel_qs_s3),
      .acct_g_res_use     (acct_g_res_use),
      .acct_g_sh_use      (acct_g_sh_use),
      .acct_g_hr_use      (acct_g_hr_use),
      .acct_q_res_use     (acct_q_res_use),
      .acct_q_sh_use      (acct_q_sh_use),
      .acct_in_total      (acct_in_total),
      .acct_out_total     (acct_out_total),
      .acct_in_sh_use     (acct_in_sh_use),
      .acct_out_sh_use    (acct_out_sh_use),
      .acct_hr_use        (acct_hr_use),
      .batch_split        (batch_split),
      .returns_covered    (returns_covered),
      .next_within        (next_within)
  );

  // batch in S3, the one the counters take at the next edge
  wire [1:0] enq_eff = adm_enq_eff_s3;
  wire [2*GIDX_W-1:0] enq_grp = adm_enq_grp_s3;
  wire [2*QIDX_W-1:0] enq_que = adm_enq_que_s3;
  wire [2*PIDX_W-1:0] enq_in_port = adm_enq_in_port_s3;
  wire [2*PIDX_W-1:0] enq_out_port = adm_enq_out_port_s3;
  wire [2*LEN_W-1:0] enq_len = adm_enq_len_s3;
  wire [2*LEN_W-1:0] enq_gr = adm_enq_gr_s3;
  wire [2*LEN_W-1:0] enq_gs = adm_enq_gs_s3;
  wire [2*LEN_W-1:0] enq_gh = adm_enq_gh_s3;
  wire [2*LEN_W-1:0] enq_qr = adm_enq_qr_s3;
  wire [2*LEN_W-1:0] enq_qs = adm_enq_qs_s3;
  wire [1:0] rel_eff = adm_rel_eff_s3;
  wire [2*GIDX_W-1:0] rel_grp = adm_rel_grp_s3;
  wire [2*QIDX_W-1:0] rel_que = adm_rel_que_s3;
  wire [2*PIDX_W-1:0] rel_in_port = adm_rel_in_port_s3;
  wire [2*PIDX_W-1:0] rel_out_port = adm_rel_out_port_s3;
  wire [2*LEN_W-1:0] rel_len = adm_rel_len_s3;
  wire [2*LEN_W-1:0] rel_gr = adm_rel_gr_s3;
  wire [2*LEN_W-1:0] rel_gs = adm_rel_gs_s3;
  wire [2*LEN_W-1:0] rel_gh = adm_rel_gh_s3;
  wire [2*LEN_W-1:0] rel_qr = adm_rel_qr_s3;
  wire [2*LEN_W-1:0] rel_qs = adm_rel_qs_s3;

  function automatic [SUM_W-1:0] wide;
    input [CNT_W-1:0] value;
    begin
      wide = {{(SUM_W - CNT_W) {1'b0}}, value};
    end
  endfunction

  function automatic [SUM_W-1:0] larger;
    input [SUM_W-1:0] first;
    input [SUM_W-1:0] second;
    begin
      larger = (first > second) ? first : second;
    end
  endfunction

  // reset in the first cycle only
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end

  // limits of the active set, per group and queue
  wire [CNT_W-1:0] gprof_reserve[0:NUM_GPROF-1];
  wire [CNT_W-1:0] gprof_hdrm_limit[0:NUM_GPROF-1];
  wire [CNT_W-1:0] qprof_reserve[0:NUM_QPROF-1];
  wire [NUM_GROUPS*CNT_W-1:0] grp_reserve;
  wire [NUM_GROUPS*CNT_W-1:0] grp_hdrm_limit;
  wire [NUM_GROUPS-1:0] grp_lossless;
  wire [NUM_QUEUES*CNT_W-1:0] que_reserve;

  genvar index;

  generate
    for (index = 0; index < NUM_GPROF; index = index + 1) begin : g_gprof
      assign gprof_reserve[index] = cfg_gprof_reserve[CNT_W*index+:CNT_W];
      assign gprof_hdrm_limit[index] = cfg_gprof_hdrm_limit[CNT_W*index+:CNT_W];
    end

    for (index = 0; index < NUM_QPROF; index = index + 1) begin : g_qprof
      assign qprof_reserve[index] = cfg_qprof_reserve[CNT_W*index+:CNT_W];
    end

    for (index = 0; index < NUM_GROUPS; index = index + 1) begin : g_grp_limit
      wire [PROF_SEL_W-1:0] profile = cfg_gsel[PROF_SEL_W*index+:PROF_SEL_W];
      assign grp_reserve[CNT_W*index+:CNT_W] = gprof_reserve[profile];
      assign grp_hdrm_limit[CNT_W*index+:CNT_W] = gprof_hdrm_limit[profile];
      assign grp_lossless[index] = cfg_gprof_lossless[profile];
    end

    for (index = 0; index < NUM_QUEUES; index = index + 1) begin : g_que_limit
      wire [PROF_SEL_W-1:0] profile = cfg_qsel[PROF_SEL_W*index+:PROF_SEL_W];
      assign que_reserve[CNT_W*index+:CNT_W] = qprof_reserve[profile];
    end
  endgenerate

  // the same limits for the batches in S1, S2 and S3, read 1, 2 and 3 cycles ago
  reg [CFG_LAG*CNT_W-1:0] past_shared_size;
  reg [CFG_LAG*CNT_W-1:0] past_hdrm_size;
  reg [CFG_LAG*NUM_GROUPS*CNT_W-1:0] past_grp_reserve;
  reg [CFG_LAG*NUM_GROUPS*CNT_W-1:0] past_grp_hdrm_limit;
  reg [CFG_LAG*NUM_GROUPS-1:0] past_grp_lossless;
  reg [CFG_LAG*NUM_QUEUES*CNT_W-1:0] past_que_reserve;

  always @(posedge clk) begin
    past_shared_size <= {past_shared_size[0+:(CFG_LAG-1)*CNT_W], cfg_shared_size};
    past_hdrm_size <= {past_hdrm_size[0+:(CFG_LAG-1)*CNT_W], cfg_hdrm_size};
    past_grp_reserve <= {past_grp_reserve[0+:(CFG_LAG-1)*NUM_GROUPS*CNT_W], grp_reserve};
    past_grp_hdrm_limit <= {past_grp_hdrm_limit[0+:(CFG_LAG-1)*NUM_GROUPS*CNT_W], grp_hdrm_limit};
    past_grp_lossless <= {past_grp_lossless[0+:(CFG_LAG-1)*NUM_GROUPS], grp_lossless};
    past_que_reserve <= {past_que_reserve[0+:(CFG_LAG-1)*NUM_QUEUES*CNT_W], que_reserve};
  end

  function automatic [CNT_W-1:0] shared_size_at;
    input integer age;
    begin
      shared_size_at = past_shared_size[CNT_W*(age-1)+:CNT_W];
    end
  endfunction

  function automatic [CNT_W-1:0] hdrm_size_at;
    input integer age;
    begin
      hdrm_size_at = past_hdrm_size[CNT_W*(age-1)+:CNT_W];
    end
  endfunction

  function automatic [CNT_W-1:0] grp_reserve_at;
    input integer age;
    input [GIDX_W-1:0] grp;
    begin
      grp_reserve_at = past_grp_reserve[NUM_GROUPS*CNT_W*(age-1)+CNT_W*grp+:CNT_W];
    end
  endfunction

  function automatic [CNT_W-1:0] grp_hdrm_limit_at;
    input integer age;
    input [GIDX_W-1:0] grp;
    begin
      grp_hdrm_limit_at = past_grp_hdrm_limit[NUM_GROUPS*CNT_W*(age-1)+CNT_W*grp+:CNT_W];
    end
  endfunction

  function automatic grp_lossless_at;
    input integer age;
    input [GIDX_W-1:0] grp;
    begin
      grp_lossless_at = past_grp_lossless[NUM_GROUPS*(age-1)+grp];
    end
  endfunction

  function automatic [CNT_W-1:0] que_reserve_at;
    input integer age;
    input [QIDX_W-1:0] que;
    begin
      que_reserve_at = past_que_reserve[NUM_QUEUES*CNT_W*(age-1)+CNT_W*que+:CNT_W];
    end
  endfunction

  // largest ingress limits a batch in flight may still use
  reg [CNT_W-1:0] held_shared_size;
  reg [CNT_W-1:0] held_hdrm_size;
  reg [NUM_GROUPS*CNT_W-1:0] held_grp_reserve;

  always @(*) begin
    held_shared_size = cfg_shared_size;
    held_hdrm_size   = cfg_hdrm_size;
    held_grp_reserve = grp_reserve;
    for (int age = 1; age <= CFG_LAG; age++) begin
      if (shared_size_at(age) > held_shared_size) begin
        held_shared_size = shared_size_at(age);
      end
      if (hdrm_size_at(age) > held_hdrm_size) begin
        held_hdrm_size = hdrm_size_at(age);
      end
      for (int grp = 0; grp < NUM_GROUPS; grp++) begin
        if (grp_reserve_at(age, grp) > held_grp_reserve[CNT_W*grp+:CNT_W]) begin
          held_grp_reserve[CNT_W*grp+:CNT_W] = grp_reserve_at(age, grp);
        end
      end
    end
  end

  // counters by index
  function automatic [CNT_W-1:0] count_at;
    input [NUM_GROUPS*CNT_W-1:0] bus;
    input [GIDX_W-1:0] index;
    begin
      count_at = bus[CNT_W*index+:CNT_W];
    end
  endfunction

  // slots of the batch in S3, ordered {rel1, rel0, enq1, enq0}
  localparam NUM_SLOTS = 4;

  wire [NUM_SLOTS-1:0] slot_eff = {rel_eff, enq_eff};
  wire [NUM_SLOTS*GIDX_W-1:0] slot_grp = {rel_grp, enq_grp};
  wire [NUM_SLOTS*QIDX_W-1:0] slot_que = {rel_que, enq_que};
  wire [NUM_SLOTS*PIDX_W-1:0] slot_in = {rel_in_port, enq_in_port};
  wire [NUM_SLOTS*PIDX_W-1:0] slot_out = {rel_out_port, enq_out_port};
  wire [NUM_SLOTS*LEN_W-1:0] slot_len = {rel_len, enq_len};
  wire [NUM_SLOTS*LEN_W-1:0] slot_gr = {rel_gr, enq_gr};
  wire [NUM_SLOTS*LEN_W-1:0] slot_gs = {rel_gs, enq_gs};
  wire [NUM_SLOTS*LEN_W-1:0] slot_gh = {rel_gh, enq_gh};
  wire [NUM_SLOTS*LEN_W-1:0] slot_qr = {rel_qr, enq_qr};
  wire [NUM_SLOTS*LEN_W-1:0] slot_qs = {rel_qs, enq_qs};

  // one slot's signed contribution when it hits, charges first
  function automatic [SUM_W-1:0] take;
    input integer slot;
    input hit;
    input [NUM_SLOTS*LEN_W-1:0] field;
    reg [SUM_W-1:0] cells;
    begin
      cells = hit ? {{(SUM_W - LEN_W) {1'b0}}, field[LEN_W*slot+:LEN_W]} : {SUM_W{1'b0}};
      take  = (slot < 2) ? cells : -cells;
    end
  endfunction

  function automatic grp_hit;
    input integer slot;
    input integer grp;
    begin
      grp_hit = slot_eff[slot] && slot_grp[GIDX_W*slot+:GIDX_W] == grp;
    end
  endfunction

  function automatic que_hit;
    input integer slot;
    input integer que;
    begin
      que_hit = slot_eff[slot] && slot_que[QIDX_W*slot+:QIDX_W] == que;
    end
  endfunction

  function automatic in_hit;
    input integer slot;
    input integer port;
    begin
      in_hit = slot_eff[slot] && slot_in[PIDX_W*slot+:PIDX_W] == port;
    end
  endfunction

  function automatic out_hit;
    input integer slot;
    input integer port;
    begin
      out_hit = slot_eff[slot] && slot_out[PIDX_W*slot+:PIDX_W] == port;
    end
  endfunction

  // Shadow counters at the width of the sums, each moved by the slots that hit it. They have
  // no reset, because a reset mux around the next value hides its sums from the solvers.
  reg [NUM_GROUPS*SUM_W-1:0] shadow_gr = {(NUM_GROUPS * SUM_W) {1'b0}};
  reg [NUM_GROUPS*SUM_W-1:0] shadow_gs = {(NUM_GROUPS * SUM_W) {1'b0}};
  reg [NUM_GROUPS*SUM_W-1:0] shadow_gh = {(NUM_GROUPS * SUM_W) {1'b0}};
  reg [NUM_QUEUES*SUM_W-1:0] shadow_qr = {(NUM_QUEUES * SUM_W) {1'b0}};
  reg [NUM_QUEUES*SUM_W-1:0] shadow_qs = {(NUM_QUEUES * SUM_W) {1'b0}};
  reg [NUM_PORTS*SUM_W-1:0] shadow_in = {(NUM_PORTS * SUM_W) {1'b0}};
  reg [NUM_PORTS*SUM_W-1:0] shadow_out = {(NUM_PORTS * SUM_W) {1'b0}};
  reg [SUM_W-1:0] shadow_us = {SUM_W{1'b0}};
  reg [SUM_W-1:0] shadow_uh = {SUM_W{1'b0}};
  reg [SUM_W-1:0] shadow_osh = {SUM_W{1'b0}};

  reg [NUM_GROUPS*SUM_W-1:0] next_gr;
  reg [NUM_GROUPS*SUM_W-1:0] next_gs;
  reg [NUM_GROUPS*SUM_W-1:0] next_gh;
  reg [NUM_QUEUES*SUM_W-1:0] next_qr;
  reg [NUM_QUEUES*SUM_W-1:0] next_qs;
  reg [NUM_PORTS*SUM_W-1:0] next_in;
  reg [NUM_PORTS*SUM_W-1:0] next_out;
  reg [SUM_W-1:0] next_us;
  reg [SUM_W-1:0] next_uh;
  reg [SUM_W-1:0] next_osh;

  always @(*) begin
    next_gr = shadow_gr;
    next_gs = shadow_gs;
    next_gh = shadow_gh;
    next_qr = shadow_qr;
    next_qs = shadow_qs;
    next_in = shadow_in;
    next_out = shadow_out;
    next_us = shadow_us;
    next_uh = shadow_uh;
    next_osh = shadow_osh;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      for (int grp = 0; grp < NUM_GROUPS; grp++) begin
        next_gr[SUM_W*grp+:SUM_W] = next_gr[SUM_W*grp+:SUM_W] + take(slot, grp_hit(slot, grp), slot_gr);
        next_gs[SUM_W*grp+:SUM_W] = next_gs[SUM_W*grp+:SUM_W] + take(slot, grp_hit(slot, grp), slot_gs);
        next_gh[SUM_W*grp+:SUM_W] = next_gh[SUM_W*grp+:SUM_W] + take(slot, grp_hit(slot, grp), slot_gh);
      end
      for (int que = 0; que < NUM_QUEUES; que++) begin
        next_qr[SUM_W*que+:SUM_W] = next_qr[SUM_W*que+:SUM_W] + take(slot, que_hit(slot, que), slot_qr);
        next_qs[SUM_W*que+:SUM_W] = next_qs[SUM_W*que+:SUM_W] + take(slot, que_hit(slot, que), slot_qs);
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        next_in[SUM_W*port+:SUM_W] = next_in[SUM_W*port+:SUM_W] + take(slot, in_hit(slot, port), slot_len);
        next_out[SUM_W*port+:SUM_W] = next_out[SUM_W*port+:SUM_W] + take(slot, out_hit(slot, port), slot_len);
      end
      next_us  = next_us + take(slot, slot_eff[slot], slot_gs);
      next_uh  = next_uh + take(slot, slot_eff[slot], slot_gh);
      next_osh = next_osh + take(slot, slot_eff[slot], slot_qs);
    end
  end

  always @(posedge clk) begin
    shadow_gr  <= next_gr;
    shadow_gs  <= next_gs;
    shadow_gh  <= next_gh;
    shadow_qr  <= next_qr;
    shadow_qs  <= next_qs;
    shadow_in  <= next_in;
    shadow_out <= next_out;
    shadow_us  <= next_us;
    shadow_uh  <= next_uh;
    shadow_osh <= next_osh;
  end

  // the value each counter of bv_acct takes at the next edge, with the slot totals it adds
  function automatic [CNT_W-1:0] pick;
    input [NUM_SLOTS-1:0] hit;
    input [NUM_SLOTS*CNT_W-1:0] totals;
    begin
      casez (hit)
        4'b???1: pick = totals[0+:CNT_W];
        4'b??10: pick = totals[CNT_W+:CNT_W];
        4'b?100: pick = totals[2*CNT_W+:CNT_W];
        4'b1000: pick = totals[3*CNT_W+:CNT_W];
        default: pick = {CNT_W{1'b0}};
      endcase
    end
  endfunction

  function automatic [CNT_W-1:0] part;
    input [NUM_SLOTS*LEN_W-1:0] field;
    input integer slot;
    begin
      part = slot_eff[slot] ? {{(CNT_W - LEN_W) {1'b0}}, field[LEN_W*slot+:LEN_W]} : {CNT_W{1'b0}};
    end
  endfunction

  function automatic [CNT_W-1:0] merged;
    input [CNT_W-1:0] value;
    input [NUM_SLOTS*LEN_W-1:0] field;
    begin
      merged = value + part(field, 0) + part(field, 1) - part(field, 2) - part(field, 3);
    end
  endfunction

  reg [NUM_GROUPS*CNT_W-1:0] rtl_gr;
  reg [NUM_GROUPS*CNT_W-1:0] rtl_gs;
  reg [NUM_GROUPS*CNT_W-1:0] rtl_gh;
  reg [NUM_QUEUES*CNT_W-1:0] rtl_qr;
  reg [NUM_QUEUES*CNT_W-1:0] rtl_qs;
  reg [NUM_PORTS*CNT_W-1:0] rtl_in;
  reg [NUM_PORTS*CNT_W-1:0] rtl_out;
  reg [CNT_W-1:0] rtl_us;
  reg [CNT_W-1:0] rtl_uh;
  reg [CNT_W-1:0] rtl_osh;
  reg [NUM_SLOTS-1:0] hit;

  always @(*) begin
    rtl_gr = acct_g_res_use;
    rtl_gs = acct_g_sh_use;
    rtl_gh = acct_g_hr_use;
    rtl_qr = acct_q_res_use;
    rtl_qs = acct_q_sh_use;
    rtl_in = acct_in_total;
    rtl_out = acct_out_total;
    rtl_us = acct_in_sh_use;
    rtl_uh = acct_hr_use;
    rtl_osh = acct_out_sh_use;
    for (int grp = 0; grp < NUM_GROUPS; grp++) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        hit[slot] = grp_hit(slot, grp);
      end
      rtl_gr[CNT_W*grp+:CNT_W] = rtl_gr[CNT_W*grp+:CNT_W] + pick(hit, u_acct.gr_total);
      rtl_gs[CNT_W*grp+:CNT_W] = rtl_gs[CNT_W*grp+:CNT_W] + pick(hit, u_acct.gs_total);
      rtl_gh[CNT_W*grp+:CNT_W] = rtl_gh[CNT_W*grp+:CNT_W] + pick(hit, u_acct.gh_total);
    end
    for (int que = 0; que < NUM_QUEUES; que++) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        hit[slot] = que_hit(slot, que);
      end
      rtl_qr[CNT_W*que+:CNT_W] = rtl_qr[CNT_W*que+:CNT_W] + pick(hit, u_acct.qr_total);
      rtl_qs[CNT_W*que+:CNT_W] = rtl_qs[CNT_W*que+:CNT_W] + pick(hit, u_acct.qs_total);
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        hit[slot] = in_hit(slot, port);
      end
      rtl_in[CNT_W*port+:CNT_W] = rtl_in[CNT_W*port+:CNT_W] + pick(hit, u_acct.in_total);
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        hit[slot] = out_hit(slot, port);
      end
      rtl_out[CNT_W*port+:CNT_W] = rtl_out[CNT_W*port+:CNT_W] + pick(hit, u_acct.out_total);
    end
    rtl_us  = merged(rtl_us, slot_gs);
    rtl_uh  = merged(rtl_uh, slot_gh);
    rtl_osh = merged(rtl_osh, slot_qs);
    if (!rst_n) begin
      rtl_gr = {(NUM_GROUPS * CNT_W) {1'b0}};
      rtl_gs = {(NUM_GROUPS * CNT_W) {1'b0}};
      rtl_gh = {(NUM_GROUPS * CNT_W) {1'b0}};
      rtl_qr = {(NUM_QUEUES * CNT_W) {1'b0}};
      rtl_qs = {(NUM_QUEUES * CNT_W) {1'b0}};
      rtl_in = {(NUM_PORTS * CNT_W) {1'b0}};
      rtl_out = {(NUM_PORTS * CNT_W) {1'b0}};
      rtl_us = {CNT_W{1'b0}};
      rtl_uh = {CNT_W{1'b0}};
      rtl_osh = {CNT_W{1'b0}};
    end
  end

  // the counters of the cycle after, as computed here
  reg [NUM_GROUPS*CNT_W-1:0] held_gr = {(NUM_GROUPS * CNT_W) {1'b0}};
  reg [NUM_GROUPS*CNT_W-1:0] held_gs = {(NUM_GROUPS * CNT_W) {1'b0}};
  reg [NUM_GROUPS*CNT_W-1:0] held_gh = {(NUM_GROUPS * CNT_W) {1'b0}};
  reg [NUM_QUEUES*CNT_W-1:0] held_qr = {(NUM_QUEUES * CNT_W) {1'b0}};
  reg [NUM_QUEUES*CNT_W-1:0] held_qs = {(NUM_QUEUES * CNT_W) {1'b0}};
  reg [NUM_PORTS*CNT_W-1:0] held_in = {(NUM_PORTS * CNT_W) {1'b0}};
  reg [NUM_PORTS*CNT_W-1:0] held_out = {(NUM_PORTS * CNT_W) {1'b0}};
  reg [CNT_W-1:0] held_us = {CNT_W{1'b0}};
  reg [CNT_W-1:0] held_uh = {CNT_W{1'b0}};
  reg [CNT_W-1:0] held_osh = {CNT_W{1'b0}};

  always @(posedge clk) begin
    held_gr  <= rtl_gr;
    held_gs  <= rtl_gs;
    held_gh  <= rtl_gh;
    held_qr  <= rtl_qr;
    held_qs  <= rtl_qs;
    held_in  <= rtl_in;
    held_out <= rtl_out;
    held_us  <= rtl_us;
    held_uh  <= rtl_uh;
    held_osh <= rtl_osh;
  end

  wire regs_follow = acct_g_res_use == held_gr && acct_g_sh_use == held_gs &&
      acct_g_hr_use == held_gh && acct_q_res_use == held_qr && acct_q_sh_use == held_qs &&
      acct_in_total == held_in && acct_out_total == held_out && acct_in_sh_use == held_us &&
      acct_hr_use == held_uh && acct_out_sh_use == held_osh;

  // every counter equals its shadow, now and after the batch
  function automatic match;
    input [NUM_GROUPS*CNT_W-1:0] counts;
    input [NUM_GROUPS*SUM_W-1:0] shadows;
    input integer size;
    begin
      match = 1'b1;
      for (int index = 0; index < size; index++) begin
        match = match && wide(counts[CNT_W*index+:CNT_W]) == shadows[SUM_W*index+:SUM_W];
      end
    end
  endfunction

  wire match_now = match(
      acct_g_res_use, shadow_gr, NUM_GROUPS
  ) && match(
      acct_g_sh_use, shadow_gs, NUM_GROUPS
  ) && match(
      acct_g_hr_use, shadow_gh, NUM_GROUPS
  ) && match(
      acct_q_res_use, shadow_qr, NUM_QUEUES
  ) && match(
      acct_q_sh_use, shadow_qs, NUM_QUEUES
  ) && match(
      acct_in_total, shadow_in, NUM_PORTS
  ) && match(
      acct_out_total, shadow_out, NUM_PORTS
  ) && match(
      acct_in_sh_use, shadow_us, 1
  ) && match(
      acct_hr_use, shadow_uh, 1
  ) && match(
      acct_out_sh_use, shadow_osh, 1
  );

  // by counter kind, each kind checked in a task of its own
  localparam NUM_KINDS = 7;

  wire [NUM_KINDS-1:0] match_next_kind = {
    match(rtl_us, next_us, 1) && match(rtl_uh, next_uh, 1) && match(rtl_osh, next_osh, 1),
    match(rtl_in, next_in, NUM_PORTS) && match(rtl_out, next_out, NUM_PORTS),
    match(rtl_qs, next_qs, NUM_QUEUES),
    match(rtl_qr, next_qr, NUM_QUEUES),
    match(rtl_gh, next_gh, NUM_GROUPS),
    match(rtl_gs, next_gs, NUM_GROUPS),
    match(rtl_gr, next_gr, NUM_GROUPS)
  };
  wire match_next = match_next_kind[KIND];

  // conservation and bounds over the shadows, now and after the batch
  wire [SUM_W-1:0] gr_cells_now;
  wire views_now;
  wire in_totals_now;
  wire out_totals_now;
  wire ports_now;
  wire pools_now;
  wire total_now;
  wire bounded_now;
  wire [SUM_W-1:0] gr_cells_next;
  wire views_next;
  wire in_totals_next;
  wire out_totals_next;
  wire ports_next;
  wire pools_next;
  wire total_next;
  wire bounded_next;

  bv_acct_update_sums #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PRIOS(NUM_PRIOS),
      .NUM_CELLS(NUM_CELLS),
      .SUM_W    (SUM_W)
  ) u_sums_now (
      .gr              (shadow_gr),
      .gs              (shadow_gs),
      .gh              (shadow_gh),
      .qr              (shadow_qr),
      .qs              (shadow_qs),
      .in_total        (shadow_in),
      .out_total       (shadow_out),
      .us              (shadow_us),
      .uh              (shadow_uh),
      .osh             (shadow_osh),
      .gr_cells        (gr_cells_now),
      .views_equal     (views_now),
      .in_totals_equal (in_totals_now),
      .out_totals_equal(out_totals_now),
      .ports_equal     (ports_now),
      .pools_equal     (pools_now),
      .total_bounded   (total_now),
      .counts_bounded  (bounded_now)
  );

  bv_acct_update_sums #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PRIOS(NUM_PRIOS),
      .NUM_CELLS(NUM_CELLS),
      .SUM_W    (SUM_W)
  ) u_sums_next (
      .gr              (next_gr),
      .gs              (next_gs),
      .gh              (next_gh),
      .qr              (next_qr),
      .qs              (next_qs),
      .in_total        (next_in),
      .out_total       (next_out),
      .us              (next_us),
      .uh              (next_uh),
      .osh             (next_osh),
      .gr_cells        (gr_cells_next),
      .views_equal     (views_next),
      .in_totals_equal (in_totals_next),
      .out_totals_equal(out_totals_next),
      .ports_equal     (ports_next),
      .pools_equal     (pools_next),
      .total_bounded   (total_next),
      .counts_bounded  (bounded_next)
  );

  // each slot lands once in every view
  // These per-slot sums let the solver carry the view sums to the next batch.
  reg slots_route;
  reg [SUM_W-1:0] routed;
  reg [SUM_W-1:0] landed;

  always @(*) begin
    slots_route = 1'b1;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      landed = take(slot, slot_eff[slot], slot_len);

      routed = {SUM_W{1'b0}};
      for (int grp = 0; grp < NUM_GROUPS; grp++) begin
        routed = routed + take(slot, grp_hit(slot, grp), slot_gr) +
            take(slot, grp_hit(slot, grp), slot_gs) + take(slot, grp_hit(slot, grp), slot_gh);
      end
      slots_route = slots_route && routed == landed;

      routed = {SUM_W{1'b0}};
      for (int que = 0; que < NUM_QUEUES; que++) begin
        routed = routed + take(slot, que_hit(slot, que), slot_qr) +
            take(slot, que_hit(slot, que), slot_qs);
      end
      slots_route = slots_route && routed == landed;

      routed = {SUM_W{1'b0}};
      for (int port = 0; port < NUM_PORTS; port++) begin
        routed = routed + take(slot, in_hit(slot, port), slot_len);
      end
      slots_route = slots_route && routed == landed;

      routed = {SUM_W{1'b0}};
      for (int port = 0; port < NUM_PORTS; port++) begin
        routed = routed + take(slot, out_hit(slot, port), slot_len);
      end
      slots_route = slots_route && routed == landed;

      routed = {SUM_W{1'b0}};
      for (int grp = 0; grp < NUM_GROUPS; grp++) begin
        routed = routed + take(slot, grp_hit(slot, grp), slot_gs);
      end
      slots_route = slots_route && routed == take(slot, slot_eff[slot], slot_gs);

      routed = {SUM_W{1'b0}};
      for (int grp = 0; grp < NUM_GROUPS; grp++) begin
        routed = routed + take(slot, grp_hit(slot, grp), slot_gh);
      end
      slots_route = slots_route && routed == take(slot, slot_eff[slot], slot_gh);

      routed = {SUM_W{1'b0}};
      for (int que = 0; que < NUM_QUEUES; que++) begin
        routed = routed + take(slot, que_hit(slot, que), slot_qs);
      end
      slots_route = slots_route && routed == take(slot, slot_eff[slot], slot_qs);

      for (int port = 0; port < NUM_PORTS; port++) begin
        routed = {SUM_W{1'b0}};
        for (int prio = 0; prio < NUM_PRIOS; prio++) begin
          routed = routed + take(slot, grp_hit(slot, port * NUM_PRIOS + prio), slot_gr) +
              take(slot, grp_hit(slot, port * NUM_PRIOS + prio), slot_gs) +
              take(slot, grp_hit(slot, port * NUM_PRIOS + prio), slot_gh);
        end
        slots_route = slots_route && routed == take(slot, in_hit(slot, port), slot_len);
        routed = {SUM_W{1'b0}};
        for (int prio = 0; prio < NUM_PRIOS; prio++) begin
          routed = routed + take(slot, que_hit(slot, port * NUM_PRIOS + prio), slot_qr) +
              take(slot, que_hit(slot, port * NUM_PRIOS + prio), slot_qs);
        end
        slots_route = slots_route && routed == take(slot, out_hit(slot, port), slot_len);
      end
    end
  end

  // charges of the batch in S3 against the limits it read
  reg charges_limited;

  always @(*) begin
    charges_limited = next_us <= larger(shadow_us, wide(shared_size_at(CFG_LAG))) &&
        next_uh <= larger(shadow_uh, wide(hdrm_size_at(CFG_LAG)));
    for (int grp = 0; grp < NUM_GROUPS; grp++) begin
      charges_limited = charges_limited && next_gr[SUM_W*grp+:SUM_W] <=
          larger(shadow_gr[SUM_W*grp+:SUM_W], wide(grp_reserve_at(CFG_LAG, grp))) &&
          next_gh[SUM_W*grp+:SUM_W] <=
          larger(shadow_gh[SUM_W*grp+:SUM_W], wide(grp_hdrm_limit_at(CFG_LAG, grp)));
    end
    for (int que = 0; que < NUM_QUEUES; que++) begin
      charges_limited = charges_limited && next_qr[SUM_W*que+:SUM_W] <=
          larger(shadow_qr[SUM_W*que+:SUM_W], wide(que_reserve_at(CFG_LAG, que)));
    end
  end

  // enqueue guarantee, charge half, assumed here: the charges of the batch in S3 fit the limits
  // it read against the counts it saw
  reg enq_charges_fit;
  reg [SUM_W-1:0] charged;

  always @(*) begin
    charged = wide(acct_in_sh_use) + take(0, slot_eff[0], slot_gs) + take(1, slot_eff[1], slot_gs);
    enq_charges_fit = charged <= larger(wide(acct_in_sh_use), wide(shared_size_at(CFG_LAG)));
    charged = wide(acct_hr_use) + take(0, slot_eff[0], slot_gh) + take(1, slot_eff[1], slot_gh);
    enq_charges_fit = enq_charges_fit &&
        charged <= larger(wide(acct_hr_use), wide(hdrm_size_at(CFG_LAG)));
    for (int grp = 0; grp < NUM_GROUPS; grp++) begin
      charged = wide(count_at(acct_g_res_use, grp)) + take(0, grp_hit(0, grp), slot_gr) +
          take(1, grp_hit(1, grp), slot_gr);
      enq_charges_fit = enq_charges_fit && charged <=
          larger(wide(count_at(acct_g_res_use, grp)), wide(grp_reserve_at(CFG_LAG, grp)));
      charged = wide(count_at(acct_g_hr_use, grp)) + take(0, grp_hit(0, grp), slot_gh) +
          take(1, grp_hit(1, grp), slot_gh);
      enq_charges_fit = enq_charges_fit && charged <=
          larger(wide(count_at(acct_g_hr_use, grp)), wide(grp_hdrm_limit_at(CFG_LAG, grp)));
    end
    for (int que = 0; que < NUM_QUEUES; que++) begin
      charged = wide(count_at(acct_q_res_use, que)) + take(0, que_hit(0, que), slot_qr) +
          take(1, que_hit(1, que), slot_qr);
      enq_charges_fit = enq_charges_fit && charged <=
          larger(wide(count_at(acct_q_res_use, que)), wide(que_reserve_at(CFG_LAG, que)));
    end
  end

  always @(*) begin
    if (started && rst_n && ENV[E_FITS]) begin
      assume (enq_charges_fit);
    end
  end

  // configuration rule, ingress half, with every limit held while a batch may still use it.
  // The next ingress total is compared with it one term at a time.
  reg [SUM_W-1:0] rule_cells;
  reg [SUM_W-1:0] next_cells;
  reg rule_covers_next;

  always @(*) begin
    rule_cells = {SUM_W{1'b0}};
    next_cells = {SUM_W{1'b0}};
    rule_covers_next = 1'b1;
    for (int grp = 0; grp < NUM_GROUPS; grp++) begin
      rule_cells = rule_cells + larger(wide(held_grp_reserve[CNT_W*grp+:CNT_W]), shadow_gr[SUM_W*grp+:SUM_W]);
      next_cells = next_cells + next_gr[SUM_W*grp+:SUM_W];
      rule_covers_next = rule_covers_next && next_cells <= rule_cells;
    end
    rule_cells = rule_cells + larger(wide(held_shared_size), shadow_us);
    next_cells = next_cells + next_us;
    rule_covers_next = rule_covers_next && next_cells <= rule_cells;
    rule_cells = rule_cells + larger(wide(held_hdrm_size), shadow_uh);
    next_cells = next_cells + next_uh;
    rule_covers_next = rule_covers_next && next_cells <= rule_cells;
  end

  // The rule is stated on the shadows, which move by the batch alone, so that a counter that
  // goes astray cannot make it unsatisfiable and hide its own failure.
  wire rule_kept = rule_cells <= CELLS;

  always @(*) begin
    if (started && ENV[E_RULE]) begin
      assume (rule_kept);
    end
  end

  // the admission pipeline keeps the split and the release checks of the batch in S3, and its
  // effective flags are reset
  always @(*) begin
    assume (rst_n || (enq_eff == 2'b00 && rel_eff == 2'b00));
    if (ENV[E_SPLIT]) begin
      assume (batch_split);
    end
    if (ENV[E_COVERED]) begin
      assume (returns_covered);
    end
  end

  wire [NUM_STATE-1:0] state = {
    total_now,
    bounded_now,
    pools_now,
    ports_now,
    out_totals_now,
    in_totals_now,
    views_now,
    match_now
  };

  wire [NUM_PROPS-1:0] props = {
    started || &state,
    regs_follow,
    next_within,
    rule_covers_next,
    charges_limited,
    slots_route,
    total_next,
    bounded_next,
    pools_next,
    ports_next,
    out_totals_next,
    in_totals_next,
    views_next,
    match_next
  };

  always @(*) begin
    for (int prop = 0; prop < NUM_PROPS; prop++) begin
      if (prop == CHECK) begin
        assert (props[prop]);
      end else if (NOW[prop] && rank(prop) < rank(CHECK)) begin
        assume (props[prop]);
      end
    end
    for (int fact = 0; fact < NUM_STATE; fact++) begin
      if (STATE[fact]) begin
        assume (state[fact]);
      end
    end
  end

  generate
    if (CHECK == P_REACH) begin : g_reach
      always @(*) begin
        cover (shadow_in[0+:SUM_W] + shadow_in[SUM_W+:SUM_W] == CELLS);
        cover (slot_eff == 4'b1111 && shadow_us != 0 && shadow_uh != 0);
      end
    end
  endgenerate

endmodule
