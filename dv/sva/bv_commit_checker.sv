module bv_commit_checker #(
    parameter NUM_PORTS = 4,
    parameter NUM_PRIOS = 8,
    parameter NUM_CELLS = 16384
) (
    clk,
    rst_n,
    top_enq_valid_s0,
    top_enq_tag_s0,
    top_rel_valid_s0,
    top_rel_tag_s0,
    adm_vrd_valid_s3,
    adm_vrd_admit_s3,
    adm_vrd_reason_s3,
    adm_vrd_tag_s3,
    adm_rel_valid_s3,
    adm_rel_error_s3,
    adm_rel_tag_s3,
    adm_drop_valid_s3,
    adm_hovf_valid_s3,
    adm_relerr_valid_s3,
    adm_malformed_s3,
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
    adm_rel_qs_s3,
    acct_g_res_use,
    acct_g_sh_use,
    acct_g_hr_use,
    acct_q_res_use,
    acct_q_sh_use,
    acct_in_total,
    acct_out_total,
    acct_in_sh_use,
    acct_out_sh_use,
    acct_hr_use
);

  // shared tables, most entries are not used here
  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_widths.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [1:0] top_enq_valid_s0;
  input wire [2*TAG_W-1:0] top_enq_tag_s0;
  input wire [1:0] top_rel_valid_s0;
  input wire [2*TAG_W-1:0] top_rel_tag_s0;
  input wire [1:0] adm_vrd_valid_s3;
  input wire [1:0] adm_vrd_admit_s3;
  input wire [2*REASON_W-1:0] adm_vrd_reason_s3;
  input wire [2*TAG_W-1:0] adm_vrd_tag_s3;
  input wire [1:0] adm_rel_valid_s3;
  input wire [2*RERR_W-1:0] adm_rel_error_s3;
  input wire [2*TAG_W-1:0] adm_rel_tag_s3;
  input wire [1:0] adm_drop_valid_s3;
  input wire [1:0] adm_hovf_valid_s3;
  input wire [1:0] adm_relerr_valid_s3;
  input wire [3:0] adm_malformed_s3;
  input wire [1:0] adm_enq_eff_s3;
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
  input wire [1:0] adm_rel_eff_s3;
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
  input wire [NUM_GROUPS*CNT_W-1:0] acct_g_res_use;
  input wire [NUM_GROUPS*CNT_W-1:0] acct_g_sh_use;
  input wire [NUM_GROUPS*CNT_W-1:0] acct_g_hr_use;
  input wire [NUM_QUEUES*CNT_W-1:0] acct_q_res_use;
  input wire [NUM_QUEUES*CNT_W-1:0] acct_q_sh_use;
  input wire [NUM_PORTS*CNT_W-1:0] acct_in_total;
  input wire [NUM_PORTS*CNT_W-1:0] acct_out_total;
  input wire [CNT_W-1:0] acct_in_sh_use;
  input wire [CNT_W-1:0] acct_out_sh_use;
  input wire [CNT_W-1:0] acct_hr_use;

  localparam SUM_W = 32;
  localparam [SUM_W-1:0] CELLS = NUM_CELLS;

  // cycles since reset, for the pipeline latency. The properties are disabled through a
  // flop cleared by the reset, so the reset net is only ever used asynchronously.
  reg [1:0] settled;
  reg live;
  reg reset_seen;

  // flops start random in simulation, so nothing is checked before the first reset
  initial reset_seen = 1'b0;
  initial live = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled <= 2'd0;
      live <= 1'b0;
      reset_seen <= 1'b1;
    end else begin
      live <= reset_seen;
      if (settled != 2'd3) begin
        settled <= settled + 2'd1;
      end
    end
  end

  function [SUM_W-1:0] field;
    input [NUM_GROUPS*CNT_W-1:0] bus;
    input integer index;
    begin
      field = {{(SUM_W - CNT_W) {1'b0}}, bus[CNT_W*index+:CNT_W]};
    end
  endfunction

  function [SUM_W-1:0] part;
    input [2*LEN_W-1:0] bus;
    input integer lane;
    input enable;
    begin
      part = enable ? {{(SUM_W - LEN_W) {1'b0}}, bus[LEN_W*lane+:LEN_W]} : {SUM_W{1'b0}};
    end
  endfunction

  // sums of the two views
  reg [SUM_W-1:0] group_cells;
  reg [SUM_W-1:0] queue_cells;
  reg [SUM_W-1:0] in_cells;
  reg [SUM_W-1:0] out_cells;
  reg [SUM_W-1:0] gs_cells;
  reg [SUM_W-1:0] gh_cells;
  reg [SUM_W-1:0] qs_cells;
  reg [NUM_PORTS-1:0] in_port_match;
  reg [NUM_PORTS-1:0] out_port_match;

  integer grp;
  integer port;
  integer owner;
  integer prio;
  reg [SUM_W-1:0] port_cells;

  always @(*) begin
    group_cells = {SUM_W{1'b0}};
    queue_cells = {SUM_W{1'b0}};
    in_cells = {SUM_W{1'b0}};
    out_cells = {SUM_W{1'b0}};
    gs_cells = {SUM_W{1'b0}};
    gh_cells = {SUM_W{1'b0}};
    qs_cells = {SUM_W{1'b0}};
    for (grp = 0; grp < NUM_GROUPS; grp = grp + 1) begin
      group_cells = group_cells + field(acct_g_res_use, grp) + field(acct_g_sh_use, grp) +
          field(acct_g_hr_use, grp);
      queue_cells = queue_cells + field(acct_q_res_use, grp) + field(acct_q_sh_use, grp);
      gs_cells = gs_cells + field(acct_g_sh_use, grp);
      gh_cells = gh_cells + field(acct_g_hr_use, grp);
      qs_cells = qs_cells + field(acct_q_sh_use, grp);
    end
    for (port = 0; port < NUM_PORTS; port = port + 1) begin
      in_cells  = in_cells + {{(SUM_W - CNT_W) {1'b0}}, acct_in_total[CNT_W*port+:CNT_W]};
      out_cells = out_cells + {{(SUM_W - CNT_W) {1'b0}}, acct_out_total[CNT_W*port+:CNT_W]};
    end
  end

  always @(*) begin
    for (owner = 0; owner < NUM_PORTS; owner = owner + 1) begin
      port_cells = {SUM_W{1'b0}};
      for (prio = 0; prio < NUM_PRIOS; prio = prio + 1) begin
        port_cells = port_cells + field(acct_g_res_use, owner * NUM_PRIOS + prio) +
            field(acct_g_sh_use, owner * NUM_PRIOS + prio) +
            field(acct_g_hr_use, owner * NUM_PRIOS + prio);
      end
      in_port_match[owner] = port_cells == {{(SUM_W - CNT_W) {1'b0}},
                                           acct_in_total[CNT_W*owner+:CNT_W]};
      port_cells = {SUM_W{1'b0}};
      for (prio = 0; prio < NUM_PRIOS; prio = prio + 1) begin
        port_cells = port_cells + field(acct_q_res_use, owner * NUM_PRIOS + prio) +
            field(acct_q_sh_use, owner * NUM_PRIOS + prio);
      end
      out_port_match[owner] = port_cells == {{(SUM_W - CNT_W) {1'b0}},
                                            acct_out_total[CNT_W*owner+:CNT_W]};
    end
  end

  // conservation
  a_views_equal :
  assert property (@(posedge clk) disable iff (!live) group_cells == queue_cells);
  a_in_totals :
  assert property (@(posedge clk) disable iff (!live) in_cells == group_cells);
  a_out_totals :
  assert property (@(posedge clk) disable iff (!live) out_cells == queue_cells);
  a_in_ports :
  assert property (@(posedge clk) disable iff (!live) &in_port_match);
  a_out_ports :
  assert property (@(posedge clk) disable iff (!live) &out_port_match);
  a_shared_in :
  assert property (@(posedge clk) disable iff (!live)
      gs_cells == {{(SUM_W - CNT_W) {1'b0}}, acct_in_sh_use});
  a_hdrm_pool :
  assert property (@(posedge clk) disable iff (!live)
      gh_cells == {{(SUM_W - CNT_W) {1'b0}}, acct_hr_use});
  a_shared_out :
  assert property (@(posedge clk) disable iff (!live)
      qs_cells == {{(SUM_W - CNT_W) {1'b0}}, acct_out_sh_use});

  // every update keeps its counter within 0 to NUM_CELLS, checked in wide signed sums
  reg [NUM_GROUPS-1:0] grp_in_range;
  reg [NUM_QUEUES-1:0] que_in_range;
  reg [NUM_PORTS-1:0] port_in_range;
  reg pools_in_range;

  function in_range;
    input [SUM_W-1:0] value;
    begin
      in_range = !value[SUM_W-1] && (value <= CELLS);
    end
  endfunction

  // counter plus the charges of effective enqueue lanes less the returns of release lanes
  function [SUM_W-1:0] updated;
    input [SUM_W-1:0] value;
    input [2*LEN_W-1:0] charge;
    input [1:0] charge_hit;
    input [2*LEN_W-1:0] ret;
    input [1:0] ret_hit;
    begin
      updated = value + part(charge, 0, charge_hit[0]) + part(charge, 1, charge_hit[1]) -
          part(ret, 0, ret_hit[0]) - part(ret, 1, ret_hit[1]);
    end
  endfunction

  genvar gi;

  generate
    for (gi = 0; gi < NUM_GROUPS; gi = gi + 1) begin : g_grp_range
      localparam [GIDX_W-1:0] GRP = gi;

      wire [1:0] enq_hit = adm_enq_eff_s3 & {
        adm_enq_grp_s3[GIDX_W+:GIDX_W] == GRP, adm_enq_grp_s3[0+:GIDX_W] == GRP
      };
      wire [1:0] rel_hit = adm_rel_eff_s3 & {
        adm_rel_grp_s3[GIDX_W+:GIDX_W] == GRP, adm_rel_grp_s3[0+:GIDX_W] == GRP
      };

      always @(*) begin
        grp_in_range[gi] = in_range(updated(field(acct_g_res_use, gi), adm_enq_gr_s3, enq_hit,
                                            adm_rel_gr_s3, rel_hit)) && in_range(
            updated(field(acct_g_sh_use, gi), adm_enq_gs_s3, enq_hit, adm_rel_gs_s3, rel_hit)) &&
            in_range(
            updated(field(acct_g_hr_use, gi), adm_enq_gh_s3, enq_hit, adm_rel_gh_s3, rel_hit));
      end
    end

    for (gi = 0; gi < NUM_QUEUES; gi = gi + 1) begin : g_que_range
      localparam [QIDX_W-1:0] QUE = gi;

      wire [1:0] enq_hit = adm_enq_eff_s3 & {
        adm_enq_que_s3[QIDX_W+:QIDX_W] == QUE, adm_enq_que_s3[0+:QIDX_W] == QUE
      };
      wire [1:0] rel_hit = adm_rel_eff_s3 & {
        adm_rel_que_s3[QIDX_W+:QIDX_W] == QUE, adm_rel_que_s3[0+:QIDX_W] == QUE
      };

      always @(*) begin
        que_in_range[gi] = in_range(updated(field(acct_q_res_use, gi), adm_enq_qr_s3, enq_hit,
                                            adm_rel_qr_s3, rel_hit)) && in_range(
            updated(field(acct_q_sh_use, gi), adm_enq_qs_s3, enq_hit, adm_rel_qs_s3, rel_hit));
      end
    end

    for (gi = 0; gi < NUM_PORTS; gi = gi + 1) begin : g_port_range
      localparam [PIDX_W-1:0] PORT = gi;

      wire [1:0] enq_in_hit = adm_enq_eff_s3 & {
        adm_enq_in_port_s3[PIDX_W+:PIDX_W] == PORT, adm_enq_in_port_s3[0+:PIDX_W] == PORT
      };
      wire [1:0] rel_in_hit = adm_rel_eff_s3 & {
        adm_rel_in_port_s3[PIDX_W+:PIDX_W] == PORT, adm_rel_in_port_s3[0+:PIDX_W] == PORT
      };
      wire [1:0] enq_out_hit = adm_enq_eff_s3 & {
        adm_enq_out_port_s3[PIDX_W+:PIDX_W] == PORT, adm_enq_out_port_s3[0+:PIDX_W] == PORT
      };
      wire [1:0] rel_out_hit = adm_rel_eff_s3 & {
        adm_rel_out_port_s3[PIDX_W+:PIDX_W] == PORT, adm_rel_out_port_s3[0+:PIDX_W] == PORT
      };
      wire [SUM_W-1:0] in_value = {{(SUM_W - CNT_W) {1'b0}}, acct_in_total[CNT_W*gi+:CNT_W]};
      wire [SUM_W-1:0] out_value = {{(SUM_W - CNT_W) {1'b0}}, acct_out_total[CNT_W*gi+:CNT_W]};

      always @(*) begin
        port_in_range[gi] =
            in_range(updated(in_value, adm_enq_len_s3, enq_in_hit, adm_rel_len_s3, rel_in_hit)) &&
            in_range(updated(out_value, adm_enq_len_s3, enq_out_hit, adm_rel_len_s3, rel_out_hit));
      end
    end
  endgenerate

  always @(*) begin
    pools_in_range = in_range(
      updated(
        {{(SUM_W - CNT_W) {1'b0}}, acct_in_sh_use},
        adm_enq_gs_s3,
        adm_enq_eff_s3,
        adm_rel_gs_s3,
        adm_rel_eff_s3)
    ) && in_range(
      updated(
        {{(SUM_W - CNT_W) {1'b0}}, acct_hr_use},
        adm_enq_gh_s3,
        adm_enq_eff_s3,
        adm_rel_gh_s3,
        adm_rel_eff_s3)
    ) && in_range(
      updated(
        {{(SUM_W - CNT_W) {1'b0}}, acct_out_sh_use},
        adm_enq_qs_s3,
        adm_enq_eff_s3,
        adm_rel_qs_s3,
        adm_rel_eff_s3)
    );
  end

  a_groups_in_range :
  assert property (@(posedge clk) disable iff (!live) &grp_in_range);
  a_queues_in_range :
  assert property (@(posedge clk) disable iff (!live) &que_in_range);
  a_ports_in_range :
  assert property (@(posedge clk) disable iff (!live) &port_in_range);
  a_pools_in_range :
  assert property (@(posedge clk) disable iff (!live) pools_in_range);

  // every lane reaches S3 exactly three cycles after S0
  a_enq_latency :
  assert property (@(posedge clk) disable iff (!live) settled == 2'd3 |-> adm_vrd_valid_s3 == $past(
      top_enq_valid_s0, 3
  ));
  a_rel_latency :
  assert property (@(posedge clk) disable iff (!live) settled == 2'd3 |-> adm_rel_valid_s3 == $past(
      top_rel_valid_s0, 3
  ));

  genvar gl;

  generate
    for (gl = 0; gl < 2; gl = gl + 1) begin : g_lane
      wire [REASON_W-1:0] reason = adm_vrd_reason_s3[REASON_W*gl+:REASON_W];
      wire [RERR_W-1:0] error = adm_rel_error_s3[RERR_W*gl+:RERR_W];
      wire [LEN_W:0] enq_group_sum = {1'b0, adm_enq_gr_s3[LEN_W*gl+:LEN_W]} +
          {1'b0, adm_enq_gs_s3[LEN_W*gl+:LEN_W]} + {1'b0, adm_enq_gh_s3[LEN_W*gl+:LEN_W]};
      wire [LEN_W:0] enq_queue_sum = {1'b0, adm_enq_qr_s3[LEN_W*gl+:LEN_W]} +
          {1'b0, adm_enq_qs_s3[LEN_W*gl+:LEN_W]};
      wire [LEN_W:0] rel_group_sum = {1'b0, adm_rel_gr_s3[LEN_W*gl+:LEN_W]} +
          {1'b0, adm_rel_gs_s3[LEN_W*gl+:LEN_W]} + {1'b0, adm_rel_gh_s3[LEN_W*gl+:LEN_W]};
      wire [LEN_W:0] rel_queue_sum = {1'b0, adm_rel_qr_s3[LEN_W*gl+:LEN_W]} +
          {1'b0, adm_rel_qs_s3[LEN_W*gl+:LEN_W]};
      wire [LEN_W:0] enq_len = {1'b0, adm_enq_len_s3[LEN_W*gl+:LEN_W]};
      wire [LEN_W:0] rel_len = {1'b0, adm_rel_len_s3[LEN_W*gl+:LEN_W]};

      a_enq_tag :
      assert property (@(posedge clk) disable iff (!live)
          settled == 2'd3 && adm_vrd_valid_s3[gl] |->
          adm_vrd_tag_s3[TAG_W*gl+:TAG_W] == $past(
          top_enq_tag_s0[TAG_W*gl+:TAG_W], 3
      ));
      a_rel_tag :
      assert property (@(posedge clk) disable iff (!live)
          settled == 2'd3 && adm_rel_valid_s3[gl] |->
          adm_rel_tag_s3[TAG_W*gl+:TAG_W] == $past(
          top_rel_tag_s0[TAG_W*gl+:TAG_W], 3
      ));

      // charges and returns come only from effective lanes and fill both views
      a_enq_effective :
      assert property (@(posedge clk) disable iff (!live)
          adm_enq_eff_s3[gl] == (adm_vrd_valid_s3[gl] && reason == RSN_ADMIT));
      a_enq_admit :
      assert property (@(posedge clk) disable iff (!live)
          adm_vrd_admit_s3[gl] == adm_enq_eff_s3[gl]);
      a_enq_parts :
      assert property (@(posedge clk) disable iff (!live)
          adm_enq_eff_s3[gl] |-> enq_group_sum == enq_len && enq_queue_sum == enq_len);
      a_rel_effective :
      assert property (@(posedge clk) disable iff (!live)
          adm_rel_eff_s3[gl] == (adm_rel_valid_s3[gl] && error == RERR_NONE));
      a_rel_parts :
      assert property (@(posedge clk) disable iff (!live)
          adm_rel_eff_s3[gl] |-> rel_group_sum == rel_len && rel_queue_sum == rel_len);

      // events
      a_drop_event :
      assert property (@(posedge clk) disable iff (!live)
          adm_drop_valid_s3[gl] == (adm_vrd_valid_s3[gl] && (reason == RSN_DROP_THRESH ||
          reason == RSN_DROP_POOL || reason == RSN_DROP_HDRM)));
      a_hovf_event :
      assert property (@(posedge clk) disable iff (!live)
          adm_hovf_valid_s3[gl] == (adm_vrd_valid_s3[gl] && reason == RSN_DROP_HDRM));
      a_relerr_event :
      assert property (@(posedge clk) disable iff (!live)
          adm_relerr_valid_s3[gl] == (adm_rel_valid_s3[gl] && error == RERR_COUNT));
      a_malformed_event :
      assert property (@(posedge clk) disable iff (!live)
          adm_malformed_s3[gl] == (adm_vrd_valid_s3[gl] && reason == RSN_MALFORMED) &&
          adm_malformed_s3[2+gl] == (adm_rel_valid_s3[gl] && error == RERR_MALFORMED));
    end
  endgenerate

endmodule

bind bv_commit bv_commit_checker #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_PRIOS(NUM_PRIOS),
    .NUM_CELLS(NUM_CELLS)
) u_commit_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .top_enq_valid_s0   (top_enq_valid_s0),
    .top_enq_tag_s0     (top_enq_tag_s0),
    .top_rel_valid_s0   (top_rel_valid_s0),
    .top_rel_tag_s0     (top_rel_tag_s0),
    .adm_vrd_valid_s3   (adm_vrd_valid_s3),
    .adm_vrd_admit_s3   (adm_vrd_admit_s3),
    .adm_vrd_reason_s3  (adm_vrd_reason_s3),
    .adm_vrd_tag_s3     (adm_vrd_tag_s3),
    .adm_rel_valid_s3   (adm_rel_valid_s3),
    .adm_rel_error_s3   (adm_rel_error_s3),
    .adm_rel_tag_s3     (adm_rel_tag_s3),
    .adm_drop_valid_s3  (adm_drop_valid_s3),
    .adm_hovf_valid_s3  (adm_hovf_valid_s3),
    .adm_relerr_valid_s3(adm_relerr_valid_s3),
    .adm_malformed_s3   (adm_malformed_s3),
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
    .acct_hr_use        (acct_hr_use)
);
