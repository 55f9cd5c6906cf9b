module bv_acct #(
    parameter NUM_PORTS = 4,
    parameter NUM_PRIOS = 8,
    parameter NUM_CELLS = 16384
) (
    clk,
    rst_n,
    pwr_enq_s1_en,
    pwr_rel_s1_en,
    pwr_rel_s2_en,
    pwr_rel_s3_en,
    pwr_group_en,
    pwr_queue_en,
    pwr_in_total_en,
    pwr_out_total_en,
    pwr_pool_en,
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
    adm_rel_qs_s3,
    acct_pool_us_s0,
    acct_pool_uh_s0,
    acct_enq_gr_s1,
    acct_enq_gs_s1,
    acct_enq_gh_s1,
    acct_enq_qr_s1,
    acct_enq_qs_s1,
    acct_rel_gr_s1,
    acct_rel_gs_s1,
    acct_rel_gh_s1,
    acct_rel_qr_s1,
    acct_rel_qs_s1,
    acct_g_res_use,
    acct_g_sh_use,
    acct_g_hr_use,
    acct_q_res_use,
    acct_q_sh_use,
    acct_in_total,
    acct_out_total,
    acct_in_sh_use,
    acct_out_sh_use,
    acct_hr_use,
    acct_rel_depth_s3,
    acct_rel_depth_end_s3
);

  `include "bv_defs.vh"
  `include "bv_widths.vh"

  input wire clk;
  input wire rst_n;
  // clock enables
  input wire [1:0] pwr_enq_s1_en;
  input wire [1:0] pwr_rel_s1_en;
  input wire [1:0] pwr_rel_s2_en;
  input wire [1:0] pwr_rel_s3_en;
  input wire [NUM_GROUPS-1:0] pwr_group_en;
  input wire [NUM_QUEUES-1:0] pwr_queue_en;
  input wire [NUM_PORTS-1:0] pwr_in_total_en;
  input wire [NUM_PORTS-1:0] pwr_out_total_en;
  input wire pwr_pool_en;
  // lanes and indices
  input wire [1:0] top_enq_valid_s0;
  input wire [1:0] top_rel_valid_s0;
  input wire [2*GIDX_W-1:0] adm_enq_grp_s0;
  input wire [2*QIDX_W-1:0] adm_enq_que_s0;
  input wire [2*GIDX_W-1:0] adm_rel_grp_s0;
  input wire [2*QIDX_W-1:0] adm_rel_que_s0;
  input wire [2*GIDX_W-1:0] adm_enq_grp_s1;
  input wire [2*QIDX_W-1:0] adm_enq_que_s1;
  input wire [2*GIDX_W-1:0] adm_rel_grp_s1;
  input wire [2*QIDX_W-1:0] adm_rel_que_s1;
  input wire [1:0] adm_rel_valid_s1;
  input wire [2*QIDX_W-1:0] adm_enq_que_s2;
  input wire [2*QIDX_W-1:0] adm_rel_que_s2;
  input wire [2*LEN_W-1:0] adm_enq_len_s2;
  input wire [2*LEN_W-1:0] adm_rel_len_s2;
  input wire [1:0] adm_rel_valid_s2;
  input wire [1:0] adm_enq_eff_s2;
  input wire [1:0] adm_rel_eff_s2;
  // deltas of the batch in s3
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
  // counter values for the lanes
  output wire [CNT_W-1:0] acct_pool_us_s0;
  output wire [CNT_W-1:0] acct_pool_uh_s0;
  output wire [2*CNT_W-1:0] acct_enq_gr_s1;
  output wire [2*CNT_W-1:0] acct_enq_gs_s1;
  output wire [2*CNT_W-1:0] acct_enq_gh_s1;
  output wire [2*CNT_W-1:0] acct_enq_qr_s1;
  output wire [2*CNT_W-1:0] acct_enq_qs_s1;
  output wire [2*CNT_W-1:0] acct_rel_gr_s1;
  output wire [2*CNT_W-1:0] acct_rel_gs_s1;
  output wire [2*CNT_W-1:0] acct_rel_gh_s1;
  output wire [2*CNT_W-1:0] acct_rel_qr_s1;
  output wire [2*CNT_W-1:0] acct_rel_qs_s1;
  // registered counters
  output wire [NUM_GROUPS*CNT_W-1:0] acct_g_res_use;
  output wire [NUM_GROUPS*CNT_W-1:0] acct_g_sh_use;
  output wire [NUM_GROUPS*CNT_W-1:0] acct_g_hr_use;
  output wire [NUM_QUEUES*CNT_W-1:0] acct_q_res_use;
  output wire [NUM_QUEUES*CNT_W-1:0] acct_q_sh_use;
  output wire [NUM_PORTS*CNT_W-1:0] acct_in_total;
  output wire [NUM_PORTS*CNT_W-1:0] acct_out_total;
  output reg [CNT_W-1:0] acct_in_sh_use;
  output reg [CNT_W-1:0] acct_out_sh_use;
  output reg [CNT_W-1:0] acct_hr_use;
  // release depths
  output wire [2*CNT_W-1:0] acct_rel_depth_s3;
  output wire [2*CNT_W-1:0] acct_rel_depth_end_s3;

  function [CNT_W-1:0] widen_len;
    input [LEN_W-1:0] value;
    input enable;
    begin
      widen_len = enable ? {{(CNT_W - LEN_W) {1'b0}}, value} : {CNT_W{1'b0}};
    end
  endfunction

  // counter plus both charges less both returns
  function [CNT_W-1:0] merge;
    input [CNT_W-1:0] value;
    input [2*LEN_W-1:0] charge;
    input [1:0] charge_en;
    input [2*LEN_W-1:0] ret;
    input [1:0] ret_en;
    begin
      merge = value + widen_len(charge[0+:LEN_W], charge_en[0]) +
          widen_len(charge[LEN_W+:LEN_W], charge_en[1]) - widen_len(ret[0+:LEN_W], ret_en[0]) -
          widen_len(ret[LEN_W+:LEN_W], ret_en[1]);
    end
  endfunction

  localparam DELTA_W = LEN_W + 2;

  // both charges less both returns, at the width of one batch's change
  function [DELTA_W-1:0] net;
    input [2*LEN_W-1:0] charge;
    input [1:0] charge_en;
    input [2*LEN_W-1:0] ret;
    input [1:0] ret_en;
    begin
      net = {2'b00, charge_en[0] ? charge[0+:LEN_W] : {LEN_W{1'b0}}} +
          {2'b00, charge_en[1] ? charge[LEN_W+:LEN_W] : {LEN_W{1'b0}}} -
          {2'b00, ret_en[0] ? ret[0+:LEN_W] : {LEN_W{1'b0}}} -
          {2'b00, ret_en[1] ? ret[LEN_W+:LEN_W] : {LEN_W{1'b0}}};
    end
  endfunction

  function [CNT_W-1:0] pick;
    input [3:0] hit;
    input [4*CNT_W-1:0] totals;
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

  genvar idx;
  genvar lane;
  genvar slot;

  // update slots of the batch in s4, ordered {rel1, rel0, enq1, enq0}
  wire [         3:0] slot_eff = {adm_rel_eff_s3, adm_enq_eff_s3};
  wire [4*GIDX_W-1:0] slot_grp = {adm_rel_grp_s3, adm_enq_grp_s3};
  wire [4*QIDX_W-1:0] slot_que = {adm_rel_que_s3, adm_enq_que_s3};
  wire [4*PIDX_W-1:0] slot_in = {adm_rel_in_port_s3, adm_enq_in_port_s3};
  wire [4*PIDX_W-1:0] slot_out = {adm_rel_out_port_s3, adm_enq_out_port_s3};

  // net change of the counter each slot targets, summed once over all four slots
  localparam NUM_KINDS = 7;
  localparam KIND_GR = 0;
  localparam KIND_GS = 1;
  localparam KIND_GH = 2;
  localparam KIND_QR = 3;
  localparam KIND_QS = 4;
  localparam KIND_IN = 5;
  localparam KIND_OUT = 6;

  wire [4*CNT_W-1:0] gr_total;
  wire [4*CNT_W-1:0] gs_total;
  wire [4*CNT_W-1:0] gh_total;
  wire [4*CNT_W-1:0] qr_total;
  wire [4*CNT_W-1:0] qs_total;
  wire [4*CNT_W-1:0] in_total;
  wire [4*CNT_W-1:0] out_total;

  generate
    for (slot = 0; slot < 4; slot = slot + 1) begin : g_slot
      wire [3:0] same_grp;
      wire [3:0] same_que;
      wire [3:0] same_in;
      wire [3:0] same_out;
      wire [NUM_KINDS*DELTA_W-1:0] narrow;
      wire [NUM_KINDS*CNT_W-1:0] wide;
      genvar other;
      genvar kind;

      for (other = 0; other < 4; other = other + 1) begin : g_other
        assign same_grp[other] = slot_eff[other] &&
            slot_grp[GIDX_W*other+:GIDX_W] == slot_grp[GIDX_W*slot+:GIDX_W];
        assign same_que[other] = slot_eff[other] &&
            slot_que[QIDX_W*other+:QIDX_W] == slot_que[QIDX_W*slot+:QIDX_W];
        assign same_in[other] = slot_eff[other] &&
            slot_in[PIDX_W*other+:PIDX_W] == slot_in[PIDX_W*slot+:PIDX_W];
        assign same_out[other] = slot_eff[other] &&
            slot_out[PIDX_W*other+:PIDX_W] == slot_out[PIDX_W*slot+:PIDX_W];
      end

      assign narrow[DELTA_W*KIND_GR+:DELTA_W] = net(
          adm_enq_gr_s3, same_grp[1:0], adm_rel_gr_s3, same_grp[3:2]
      );
      assign narrow[DELTA_W*KIND_GS+:DELTA_W] = net(
          adm_enq_gs_s3, same_grp[1:0], adm_rel_gs_s3, same_grp[3:2]
      );
      assign narrow[DELTA_W*KIND_GH+:DELTA_W] = net(
          adm_enq_gh_s3, same_grp[1:0], adm_rel_gh_s3, same_grp[3:2]
      );
      assign narrow[DELTA_W*KIND_QR+:DELTA_W] = net(
          adm_enq_qr_s3, same_que[1:0], adm_rel_qr_s3, same_que[3:2]
      );
      assign narrow[DELTA_W*KIND_QS+:DELTA_W] = net(
          adm_enq_qs_s3, same_que[1:0], adm_rel_qs_s3, same_que[3:2]
      );
      assign narrow[DELTA_W*KIND_IN+:DELTA_W] = net(
          adm_enq_len_s3, same_in[1:0], adm_rel_len_s3, same_in[3:2]
      );
      assign narrow[DELTA_W*KIND_OUT+:DELTA_W] = net(
          adm_enq_len_s3, same_out[1:0], adm_rel_len_s3, same_out[3:2]
      );

      // sign extension to the counter width, or wraparound in builds with narrower counters
      for (kind = 0; kind < NUM_KINDS; kind = kind + 1) begin : g_kind
        wire [DELTA_W-1:0] value = narrow[DELTA_W*kind+:DELTA_W];

        if (CNT_W > DELTA_W) begin : g_extend
          assign wide[CNT_W*kind+:CNT_W] = {{(CNT_W - DELTA_W) {value[DELTA_W-1]}}, value};
        end else if (CNT_W == DELTA_W) begin : g_same
          assign wide[CNT_W*kind+:CNT_W] = value;
        end else begin : g_wrap
          assign wide[CNT_W*kind+:CNT_W] = value[CNT_W-1:0];
          wire unused_high = &{1'b0, value[DELTA_W-1:CNT_W]};
        end
      end

      assign gr_total[CNT_W*slot+:CNT_W]  = wide[CNT_W*KIND_GR+:CNT_W];
      assign gs_total[CNT_W*slot+:CNT_W]  = wide[CNT_W*KIND_GS+:CNT_W];
      assign gh_total[CNT_W*slot+:CNT_W]  = wide[CNT_W*KIND_GH+:CNT_W];
      assign qr_total[CNT_W*slot+:CNT_W]  = wide[CNT_W*KIND_QR+:CNT_W];
      assign qs_total[CNT_W*slot+:CNT_W]  = wide[CNT_W*KIND_QS+:CNT_W];
      assign in_total[CNT_W*slot+:CNT_W]  = wide[CNT_W*KIND_IN+:CNT_W];
      assign out_total[CNT_W*slot+:CNT_W] = wide[CNT_W*KIND_OUT+:CNT_W];
    end
  endgenerate

  // s4 counter add, each counter takes the total of a slot that targets it
  wire [NUM_GROUPS*CNT_W-1:0] g_res_next;
  wire [NUM_GROUPS*CNT_W-1:0] g_sh_next;
  wire [NUM_GROUPS*CNT_W-1:0] g_hr_next;
  wire [NUM_QUEUES*CNT_W-1:0] q_res_next;
  wire [NUM_QUEUES*CNT_W-1:0] q_sh_next;
  wire [NUM_GROUPS-1:0] group_update;
  wire [NUM_QUEUES-1:0] queue_update;
  wire [NUM_PORTS-1:0] in_update;
  wire [NUM_PORTS-1:0] out_update;

  generate
    for (idx = 0; idx < NUM_GROUPS; idx = idx + 1) begin : g_group
      localparam [GIDX_W-1:0] GRP = idx;

      wire gclk;
      reg [CNT_W-1:0] res_use;
      reg [CNT_W-1:0] sh_use;
      reg [CNT_W-1:0] hr_use;

      wire [3:0] hit = slot_eff & {
        slot_grp[3*GIDX_W+:GIDX_W] == GRP,
        slot_grp[2*GIDX_W+:GIDX_W] == GRP,
        slot_grp[GIDX_W+:GIDX_W] == GRP,
        slot_grp[0+:GIDX_W] == GRP
      };

      assign group_update[idx] = hit != 4'b0000;
      assign g_res_next[CNT_W*idx+:CNT_W] = res_use + pick(hit, gr_total);
      assign g_sh_next[CNT_W*idx+:CNT_W] = sh_use + pick(hit, gs_total);
      assign g_hr_next[CNT_W*idx+:CNT_W] = hr_use + pick(hit, gh_total);

      bv_clk_gate u_gate (
          .clk(clk),
          .en(pwr_group_en[idx]),
          .test_en(1'b0),
          .gclk(gclk)
      );

      always @(posedge gclk or negedge rst_n) begin
        if (!rst_n) begin
          res_use <= {CNT_W{1'b0}};
          sh_use  <= {CNT_W{1'b0}};
          hr_use  <= {CNT_W{1'b0}};
        end else if (group_update[idx]) begin
          res_use <= g_res_next[CNT_W*idx+:CNT_W];
          sh_use  <= g_sh_next[CNT_W*idx+:CNT_W];
          hr_use  <= g_hr_next[CNT_W*idx+:CNT_W];
        end
      end

      assign acct_g_res_use[CNT_W*idx+:CNT_W] = res_use;
      assign acct_g_sh_use[CNT_W*idx+:CNT_W]  = sh_use;
      assign acct_g_hr_use[CNT_W*idx+:CNT_W]  = hr_use;
    end

    for (idx = 0; idx < NUM_QUEUES; idx = idx + 1) begin : g_queue
      localparam [QIDX_W-1:0] QUE = idx;

      wire gclk;
      reg [CNT_W-1:0] res_use;
      reg [CNT_W-1:0] sh_use;

      wire [3:0] hit = slot_eff & {
        slot_que[3*QIDX_W+:QIDX_W] == QUE,
        slot_que[2*QIDX_W+:QIDX_W] == QUE,
        slot_que[QIDX_W+:QIDX_W] == QUE,
        slot_que[0+:QIDX_W] == QUE
      };

      assign queue_update[idx] = hit != 4'b0000;
      assign q_res_next[CNT_W*idx+:CNT_W] = res_use + pick(hit, qr_total);
      assign q_sh_next[CNT_W*idx+:CNT_W] = sh_use + pick(hit, qs_total);

      bv_clk_gate u_gate (
          .clk(clk),
          .en(pwr_queue_en[idx]),
          .test_en(1'b0),
          .gclk(gclk)
      );

      always @(posedge gclk or negedge rst_n) begin
        if (!rst_n) begin
          res_use <= {CNT_W{1'b0}};
          sh_use  <= {CNT_W{1'b0}};
        end else if (queue_update[idx]) begin
          res_use <= q_res_next[CNT_W*idx+:CNT_W];
          sh_use  <= q_sh_next[CNT_W*idx+:CNT_W];
        end
      end

      assign acct_q_res_use[CNT_W*idx+:CNT_W] = res_use;
      assign acct_q_sh_use[CNT_W*idx+:CNT_W]  = sh_use;
    end

    for (idx = 0; idx < NUM_PORTS; idx = idx + 1) begin : g_port
      localparam [PIDX_W-1:0] PORT = idx;

      wire in_gclk;
      wire out_gclk;
      reg [CNT_W-1:0] in_total_q;
      reg [CNT_W-1:0] out_total_q;

      wire [3:0] in_hit = slot_eff & {
        slot_in[3*PIDX_W+:PIDX_W] == PORT,
        slot_in[2*PIDX_W+:PIDX_W] == PORT,
        slot_in[PIDX_W+:PIDX_W] == PORT,
        slot_in[0+:PIDX_W] == PORT
      };
      wire [3:0] out_hit = slot_eff & {
        slot_out[3*PIDX_W+:PIDX_W] == PORT,
        slot_out[2*PIDX_W+:PIDX_W] == PORT,
        slot_out[PIDX_W+:PIDX_W] == PORT,
        slot_out[0+:PIDX_W] == PORT
      };

      assign in_update[idx]  = in_hit != 4'b0000;
      assign out_update[idx] = out_hit != 4'b0000;

      bv_clk_gate u_in_gate (
          .clk(clk),
          .en(pwr_in_total_en[idx]),
          .test_en(1'b0),
          .gclk(in_gclk)
      );

      always @(posedge in_gclk or negedge rst_n) begin
        if (!rst_n) begin
          in_total_q <= {CNT_W{1'b0}};
        end else if (in_update[idx]) begin
          in_total_q <= in_total_q + pick(in_hit, in_total);
        end
      end

      bv_clk_gate u_out_gate (
          .clk(clk),
          .en(pwr_out_total_en[idx]),
          .test_en(1'b0),
          .gclk(out_gclk)
      );

      always @(posedge out_gclk or negedge rst_n) begin
        if (!rst_n) begin
          out_total_q <= {CNT_W{1'b0}};
        end else if (out_update[idx]) begin
          out_total_q <= out_total_q + pick(out_hit, out_total);
        end
      end

      assign acct_in_total[CNT_W*idx+:CNT_W]  = in_total_q;
      assign acct_out_total[CNT_W*idx+:CNT_W] = out_total_q;
    end
  endgenerate

  wire [CNT_W-1:0] in_sh_next = merge(
      acct_in_sh_use, adm_enq_gs_s3, adm_enq_eff_s3, adm_rel_gs_s3, adm_rel_eff_s3
  );
  wire [CNT_W-1:0] out_sh_next = merge(
      acct_out_sh_use, adm_enq_qs_s3, adm_enq_eff_s3, adm_rel_qs_s3, adm_rel_eff_s3
  );
  wire [CNT_W-1:0] hr_next = merge(
      acct_hr_use, adm_enq_gh_s3, adm_enq_eff_s3, adm_rel_gh_s3, adm_rel_eff_s3
  );

  // pools
  wire pool_update = slot_eff != 4'b0000;
  wire pool_gclk;

  bv_clk_gate u_pool_gate (
      .clk(clk),
      .en(pwr_pool_en),
      .test_en(1'b0),
      .gclk(pool_gclk)
  );

  always @(posedge pool_gclk or negedge rst_n) begin
    if (!rst_n) begin
      acct_in_sh_use  <= {CNT_W{1'b0}};
      acct_out_sh_use <= {CNT_W{1'b0}};
      acct_hr_use     <= {CNT_W{1'b0}};
    end else if (pool_update) begin
      acct_in_sh_use  <= in_sh_next;
      acct_out_sh_use <= out_sh_next;
      acct_hr_use     <= hr_next;
    end
  end

  assign acct_pool_us_s0 = in_sh_next;
  assign acct_pool_uh_s0 = hr_next;

  // s1 prefetch of the merged values, up to batch n - 3
  wire [2*CNT_W-1:0] enq_gr_s1;
  wire [2*CNT_W-1:0] enq_gs_s1;
  wire [2*CNT_W-1:0] enq_gh_s1;
  wire [2*CNT_W-1:0] enq_qr_s1;
  wire [2*CNT_W-1:0] enq_qs_s1;
  wire [2*CNT_W-1:0] rel_gr_s1;
  wire [2*CNT_W-1:0] rel_gs_s1;
  wire [2*CNT_W-1:0] rel_gh_s1;
  wire [2*CNT_W-1:0] rel_qr_s1;
  wire [2*CNT_W-1:0] rel_qs_s1;

  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_prefetch
      wire [GIDX_W-1:0] enq_grp = adm_enq_grp_s0[GIDX_W*lane+:GIDX_W];
      wire [QIDX_W-1:0] enq_que = adm_enq_que_s0[QIDX_W*lane+:QIDX_W];
      wire [GIDX_W-1:0] rel_grp = adm_rel_grp_s0[GIDX_W*lane+:GIDX_W];
      wire [QIDX_W-1:0] rel_que = adm_rel_que_s0[QIDX_W*lane+:QIDX_W];

      wire enq_gclk;
      wire rel_gclk;
      reg [CNT_W-1:0] enq_gr;
      reg [CNT_W-1:0] enq_gs;
      reg [CNT_W-1:0] enq_gh;
      reg [CNT_W-1:0] enq_qr;
      reg [CNT_W-1:0] enq_qs;
      reg [CNT_W-1:0] rel_gr;
      reg [CNT_W-1:0] rel_gs;
      reg [CNT_W-1:0] rel_gh;
      reg [CNT_W-1:0] rel_qr;
      reg [CNT_W-1:0] rel_qs;

      bv_clk_gate u_enq_gate (
          .clk(clk),
          .en(pwr_enq_s1_en[lane]),
          .test_en(1'b0),
          .gclk(enq_gclk)
      );

      always @(posedge enq_gclk) begin
        if (top_enq_valid_s0[lane]) begin
          enq_gr <= g_res_next[CNT_W*enq_grp+:CNT_W];
          enq_gs <= g_sh_next[CNT_W*enq_grp+:CNT_W];
          enq_gh <= g_hr_next[CNT_W*enq_grp+:CNT_W];
          enq_qr <= q_res_next[CNT_W*enq_que+:CNT_W];
          enq_qs <= q_sh_next[CNT_W*enq_que+:CNT_W];
        end
      end

      bv_clk_gate u_rel_gate (
          .clk(clk),
          .en(pwr_rel_s1_en[lane]),
          .test_en(1'b0),
          .gclk(rel_gclk)
      );

      always @(posedge rel_gclk) begin
        if (top_rel_valid_s0[lane]) begin
          rel_gr <= g_res_next[CNT_W*rel_grp+:CNT_W];
          rel_gs <= g_sh_next[CNT_W*rel_grp+:CNT_W];
          rel_gh <= g_hr_next[CNT_W*rel_grp+:CNT_W];
          rel_qr <= q_res_next[CNT_W*rel_que+:CNT_W];
          rel_qs <= q_sh_next[CNT_W*rel_que+:CNT_W];
        end
      end

      assign enq_gr_s1[CNT_W*lane+:CNT_W] = enq_gr;
      assign enq_gs_s1[CNT_W*lane+:CNT_W] = enq_gs;
      assign enq_gh_s1[CNT_W*lane+:CNT_W] = enq_gh;
      assign enq_qr_s1[CNT_W*lane+:CNT_W] = enq_qr;
      assign enq_qs_s1[CNT_W*lane+:CNT_W] = enq_qs;
      assign rel_gr_s1[CNT_W*lane+:CNT_W] = rel_gr;
      assign rel_gs_s1[CNT_W*lane+:CNT_W] = rel_gs;
      assign rel_gh_s1[CNT_W*lane+:CNT_W] = rel_gh;
      assign rel_qr_s1[CNT_W*lane+:CNT_W] = rel_qr;
      assign rel_qs_s1[CNT_W*lane+:CNT_W] = rel_qs;
    end
  endgenerate

  // s2 forwarding of batch n - 2, which sits in the update slots
  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_forward
      wire [GIDX_W-1:0] enq_grp = adm_enq_grp_s1[GIDX_W*lane+:GIDX_W];
      wire [QIDX_W-1:0] enq_que = adm_enq_que_s1[QIDX_W*lane+:QIDX_W];
      wire [GIDX_W-1:0] rel_grp = adm_rel_grp_s1[GIDX_W*lane+:GIDX_W];
      wire [QIDX_W-1:0] rel_que = adm_rel_que_s1[QIDX_W*lane+:QIDX_W];

      wire [3:0] enq_grp_hit = slot_eff & {
        slot_grp[3*GIDX_W+:GIDX_W] == enq_grp,
        slot_grp[2*GIDX_W+:GIDX_W] == enq_grp,
        slot_grp[GIDX_W+:GIDX_W] == enq_grp,
        slot_grp[0+:GIDX_W] == enq_grp
      };
      wire [3:0] enq_que_hit = slot_eff & {
        slot_que[3*QIDX_W+:QIDX_W] == enq_que,
        slot_que[2*QIDX_W+:QIDX_W] == enq_que,
        slot_que[QIDX_W+:QIDX_W] == enq_que,
        slot_que[0+:QIDX_W] == enq_que
      };
      wire [3:0] rel_grp_hit = slot_eff & {
        slot_grp[3*GIDX_W+:GIDX_W] == rel_grp,
        slot_grp[2*GIDX_W+:GIDX_W] == rel_grp,
        slot_grp[GIDX_W+:GIDX_W] == rel_grp,
        slot_grp[0+:GIDX_W] == rel_grp
      };
      wire [3:0] rel_que_hit = slot_eff & {
        slot_que[3*QIDX_W+:QIDX_W] == rel_que,
        slot_que[2*QIDX_W+:QIDX_W] == rel_que,
        slot_que[QIDX_W+:QIDX_W] == rel_que,
        slot_que[0+:QIDX_W] == rel_que
      };

      assign acct_enq_gr_s1[CNT_W*lane+:CNT_W] = enq_gr_s1[CNT_W*lane+:CNT_W] + pick(
          enq_grp_hit, gr_total
      );
      assign acct_enq_gs_s1[CNT_W*lane+:CNT_W] = enq_gs_s1[CNT_W*lane+:CNT_W] + pick(
          enq_grp_hit, gs_total
      );
      assign acct_enq_gh_s1[CNT_W*lane+:CNT_W] = enq_gh_s1[CNT_W*lane+:CNT_W] + pick(
          enq_grp_hit, gh_total
      );
      assign acct_enq_qr_s1[CNT_W*lane+:CNT_W] = enq_qr_s1[CNT_W*lane+:CNT_W] + pick(
          enq_que_hit, qr_total
      );
      assign acct_enq_qs_s1[CNT_W*lane+:CNT_W] = enq_qs_s1[CNT_W*lane+:CNT_W] + pick(
          enq_que_hit, qs_total
      );
      assign acct_rel_gr_s1[CNT_W*lane+:CNT_W] = rel_gr_s1[CNT_W*lane+:CNT_W] + pick(
          rel_grp_hit, gr_total
      );
      assign acct_rel_gs_s1[CNT_W*lane+:CNT_W] = rel_gs_s1[CNT_W*lane+:CNT_W] + pick(
          rel_grp_hit, gs_total
      );
      assign acct_rel_gh_s1[CNT_W*lane+:CNT_W] = rel_gh_s1[CNT_W*lane+:CNT_W] + pick(
          rel_grp_hit, gh_total
      );
      assign acct_rel_qr_s1[CNT_W*lane+:CNT_W] = rel_qr_s1[CNT_W*lane+:CNT_W] + pick(
          rel_que_hit, qr_total
      );
      assign acct_rel_qs_s1[CNT_W*lane+:CNT_W] = rel_qs_s1[CNT_W*lane+:CNT_W] + pick(
          rel_que_hit, qs_total
      );
    end
  endgenerate

  // s2 release queue depth
  wire [2*CNT_W-1:0] rel_depth_s2;

  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_depth2
      wire gclk;
      reg [CNT_W-1:0] depth;

      bv_clk_gate u_gate (
          .clk(clk),
          .en(pwr_rel_s2_en[lane]),
          .test_en(1'b0),
          .gclk(gclk)
      );

      always @(posedge gclk) begin
        if (adm_rel_valid_s1[lane]) begin
          depth <= acct_rel_qr_s1[CNT_W*lane+:CNT_W] + acct_rel_qs_s1[CNT_W*lane+:CNT_W];
        end
      end

      assign rel_depth_s2[CNT_W*lane+:CNT_W] = depth;
    end
  endgenerate

  // s3 depth at batch start and end
  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_depth3
      wire [QIDX_W-1:0] que = adm_rel_que_s2[QIDX_W*lane+:QIDX_W];

      wire [1:0] prev_enq = adm_enq_eff_s3 & {
        adm_enq_que_s3[QIDX_W+:QIDX_W] == que, adm_enq_que_s3[0+:QIDX_W] == que
      };
      wire [1:0] prev_rel = adm_rel_eff_s3 & {
        adm_rel_que_s3[QIDX_W+:QIDX_W] == que, adm_rel_que_s3[0+:QIDX_W] == que
      };
      wire [1:0] own_enq = {
        adm_enq_que_s2[QIDX_W+:QIDX_W] == que, adm_enq_que_s2[0+:QIDX_W] == que
      };
      wire [1:0] own_rel = adm_rel_eff_s2 & {
        adm_rel_que_s2[QIDX_W+:QIDX_W] == que, adm_rel_que_s2[0+:QIDX_W] == que
      };

      wire [CNT_W-1:0] start = merge(
          rel_depth_s2[CNT_W*lane+:CNT_W], adm_enq_len_s3, prev_enq, adm_rel_len_s3, prev_rel
      );
      wire [CNT_W-1:0] end_none = merge(start, adm_enq_len_s2, 2'b00, adm_rel_len_s2, own_rel);
      wire [CNT_W-1:0] end_enq0 = merge(
          start, adm_enq_len_s2, own_enq & 2'b01, adm_rel_len_s2, own_rel
      );
      wire [CNT_W-1:0] end_enq1 = merge(
          start, adm_enq_len_s2, own_enq & 2'b10, adm_rel_len_s2, own_rel
      );
      wire [CNT_W-1:0] end_both = merge(start, adm_enq_len_s2, own_enq, adm_rel_len_s2, own_rel);

      reg [CNT_W-1:0] depth_end;

      always @(*) begin
        case (adm_enq_eff_s2)
          2'b01:   depth_end = end_enq0;
          2'b10:   depth_end = end_enq1;
          2'b11:   depth_end = end_both;
          default: depth_end = end_none;
        endcase
      end

      wire gclk;
      reg [CNT_W-1:0] depth_start_q;
      reg [CNT_W-1:0] depth_end_q;

      bv_clk_gate u_gate (
          .clk(clk),
          .en(pwr_rel_s3_en[lane]),
          .test_en(1'b0),
          .gclk(gclk)
      );

      always @(posedge gclk) begin
        if (adm_rel_valid_s2[lane]) begin
          depth_start_q <= start;
          depth_end_q   <= depth_end;
        end
      end

      assign acct_rel_depth_s3[CNT_W*lane+:CNT_W] = depth_start_q;
      assign acct_rel_depth_end_s3[CNT_W*lane+:CNT_W] = depth_end_q;
    end
  endgenerate

endmodule
