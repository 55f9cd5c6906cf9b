module bv_formal_commit_props #(
    parameter NUM_PORTS = 4,
    parameter NUM_PRIOS = 8,
    parameter NUM_CELLS = 16384
) (
    clk,
    rst_n,
    cfg_shared_size,
    cfg_hdrm_size,
    cfg_gprof_reserve,
    cfg_gprof_hdrm_limit,
    cfg_qprof_reserve,
    cfg_gsel,
    cfg_qsel,
    adm_vrd_valid_s3,
    adm_vrd_reason_s3,
    adm_rel_valid_s3,
    adm_rel_error_s3,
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
    acct_hr_use,
    rel_valid_s1,
    rel_grp_s1,
    rel_que_s1,
    fetch_gr_s1,
    fetch_gs_s1,
    fetch_gh_s1,
    fetch_qr_s1,
    fetch_qs_s1,
    rel_valid_s2,
    rel_malformed_s2,
    rel_len_s2,
    rel_grp_s2,
    rel_que_s2,
    rel_cnt_gt_s2,
    rel_cnt_gh_s2,
    rel_cnt_gs_s2,
    rel_cnt_qt_s2,
    rel_cnt_qs_s2,
    rel_grp_match_s2,
    rel_que_match_s2,
    rel_same_grp_s2,
    rel_same_que_s2,
    rel_len_pair_s2,
    rel_eff_s2,
    rel_gr_s2,
    rel_gs_s2,
    rel_gh_s2,
    rel_qr_s2,
    rel_qs_s2
);

  // shared include, most of its constants belong to other units
  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_widths.vh"
  /* verilator lint_on UNUSEDPARAM */

  // counts reach the release decision saturated to 13 bits
  localparam ROOM_W = 13;

  input wire clk;
  input wire rst_n;
  input wire [CNT_W-1:0] cfg_shared_size;
  input wire [CNT_W-1:0] cfg_hdrm_size;
  input wire [NUM_GPROF*CNT_W-1:0] cfg_gprof_reserve;
  input wire [NUM_GPROF*CNT_W-1:0] cfg_gprof_hdrm_limit;
  input wire [NUM_QPROF*CNT_W-1:0] cfg_qprof_reserve;
  input wire [NUM_GROUPS*PROF_SEL_W-1:0] cfg_gsel;
  input wire [NUM_QUEUES*PROF_SEL_W-1:0] cfg_qsel;
  input wire [1:0] adm_vrd_valid_s3;
  input wire [2*REASON_W-1:0] adm_vrd_reason_s3;
  input wire [1:0] adm_rel_valid_s3;
  input wire [2*RERR_W-1:0] adm_rel_error_s3;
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
  input wire [1:0] rel_valid_s1;
  input wire [2*GIDX_W-1:0] rel_grp_s1;
  input wire [2*QIDX_W-1:0] rel_que_s1;
  input wire [2*CNT_W-1:0] fetch_gr_s1;
  input wire [2*CNT_W-1:0] fetch_gs_s1;
  input wire [2*CNT_W-1:0] fetch_gh_s1;
  input wire [2*CNT_W-1:0] fetch_qr_s1;
  input wire [2*CNT_W-1:0] fetch_qs_s1;
  input wire [1:0] rel_valid_s2;
  input wire [1:0] rel_malformed_s2;
  input wire [2*LEN_W-1:0] rel_len_s2;
  input wire [2*GIDX_W-1:0] rel_grp_s2;
  input wire [2*QIDX_W-1:0] rel_que_s2;
  input wire [2*ROOM_W-1:0] rel_cnt_gt_s2;
  input wire [2*ROOM_W-1:0] rel_cnt_gh_s2;
  input wire [2*ROOM_W-1:0] rel_cnt_gs_s2;
  input wire [2*ROOM_W-1:0] rel_cnt_qt_s2;
  input wire [2*ROOM_W-1:0] rel_cnt_qs_s2;
  input wire [7:0] rel_grp_match_s2;
  input wire [7:0] rel_que_match_s2;
  input wire rel_same_grp_s2;
  input wire rel_same_que_s2;
  input wire [LEN_W:0] rel_len_pair_s2;
  input wire [1:0] rel_eff_s2;
  input wire [2*LEN_W-1:0] rel_gr_s2;
  input wire [2*LEN_W-1:0] rel_gs_s2;
  input wire [2*LEN_W-1:0] rel_gh_s2;
  input wire [2*LEN_W-1:0] rel_qr_s2;
  input wire [2*LEN_W-1:0] rel_qs_s2;

  // signed sums wide enough for every counter of the build
  localparam SUM_W = 32;
  localparam NUM_SLOTS = 4;
  localparam signed [SUM_W-1:0] CELLS = NUM_CELLS;

  // flops start random in simulation, so nothing is checked before a reset has been seen
  reg reset_seen;
  reg live;
  reg was_live;

  initial reset_seen = 1'b0;
  initial live = 1'b0;
  initial was_live = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
      live <= 1'b0;
      was_live <= 1'b0;
    end else begin
      live <= reset_seen;
      was_live <= live;
    end
  end

  // slots of the batch in S3, charges first
  wire [NUM_SLOTS-1:0] slot_eff = {adm_rel_eff_s3, adm_enq_eff_s3};
  wire [NUM_SLOTS*GIDX_W-1:0] slot_grp = {adm_rel_grp_s3, adm_enq_grp_s3};
  wire [NUM_SLOTS*QIDX_W-1:0] slot_que = {adm_rel_que_s3, adm_enq_que_s3};
  wire [NUM_SLOTS*PIDX_W-1:0] slot_in = {adm_rel_in_port_s3, adm_enq_in_port_s3};
  wire [NUM_SLOTS*PIDX_W-1:0] slot_out = {adm_rel_out_port_s3, adm_enq_out_port_s3};
  wire [NUM_SLOTS*LEN_W-1:0] slot_len = {adm_rel_len_s3, adm_enq_len_s3};
  wire [NUM_SLOTS*LEN_W-1:0] slot_gr = {adm_rel_gr_s3, adm_enq_gr_s3};
  wire [NUM_SLOTS*LEN_W-1:0] slot_gs = {adm_rel_gs_s3, adm_enq_gs_s3};
  wire [NUM_SLOTS*LEN_W-1:0] slot_gh = {adm_rel_gh_s3, adm_enq_gh_s3};
  wire [NUM_SLOTS*LEN_W-1:0] slot_qr = {adm_rel_qr_s3, adm_enq_qr_s3};
  wire [NUM_SLOTS*LEN_W-1:0] slot_qs = {adm_rel_qs_s3, adm_enq_qs_s3};

  function automatic signed [SUM_W-1:0] count(input [CNT_W-1:0] value);
    begin
      count = {{(SUM_W - CNT_W) {1'b0}}, value};
    end
  endfunction

  // one slot's signed contribution when it hits
  function automatic signed [SUM_W-1:0] take(input integer slot, input hit,
                                             input [NUM_SLOTS*LEN_W-1:0] field);
    reg signed [SUM_W-1:0] cells;
    begin
      cells = hit ? {{(SUM_W - LEN_W) {1'b0}}, field[LEN_W*slot+:LEN_W]} : {SUM_W{1'b0}};
      take  = (slot < 2) ? cells : -cells;
    end
  endfunction

  // counters as they must stand after the batch in S3
  reg signed [SUM_W-1:0] next_gr[0:NUM_GROUPS-1];
  reg signed [SUM_W-1:0] next_gs[0:NUM_GROUPS-1];
  reg signed [SUM_W-1:0] next_gh[0:NUM_GROUPS-1];
  reg signed [SUM_W-1:0] next_qr[0:NUM_QUEUES-1];
  reg signed [SUM_W-1:0] next_qs[0:NUM_QUEUES-1];
  reg signed [SUM_W-1:0] next_in[0:NUM_PORTS-1];
  reg signed [SUM_W-1:0] next_out[0:NUM_PORTS-1];
  reg signed [SUM_W-1:0] next_us;
  reg signed [SUM_W-1:0] next_uh;
  reg signed [SUM_W-1:0] next_osh;
  reg returns_covered;
  reg signed [SUM_W-1:0] returned;

  always @(*) begin
    returns_covered = 1'b1;
    for (int grp = 0; grp < NUM_GROUPS; grp++) begin
      next_gr[grp] = count(acct_g_res_use[CNT_W*grp+:CNT_W]);
      next_gs[grp] = count(acct_g_sh_use[CNT_W*grp+:CNT_W]);
      next_gh[grp] = count(acct_g_hr_use[CNT_W*grp+:CNT_W]);
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        next_gr[grp] += take(
            slot, slot_eff[slot] && slot_grp[GIDX_W*slot+:GIDX_W] == GIDX_W'(grp), slot_gr
        );
        next_gs[grp] += take(
            slot, slot_eff[slot] && slot_grp[GIDX_W*slot+:GIDX_W] == GIDX_W'(grp), slot_gs
        );
        next_gh[grp] += take(
            slot, slot_eff[slot] && slot_grp[GIDX_W*slot+:GIDX_W] == GIDX_W'(grp), slot_gh
        );
      end
    end
    for (int que = 0; que < NUM_QUEUES; que++) begin
      next_qr[que] = count(acct_q_res_use[CNT_W*que+:CNT_W]);
      next_qs[que] = count(acct_q_sh_use[CNT_W*que+:CNT_W]);
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        next_qr[que] += take(
            slot, slot_eff[slot] && slot_que[QIDX_W*slot+:QIDX_W] == QIDX_W'(que), slot_qr
        );
        next_qs[que] += take(
            slot, slot_eff[slot] && slot_que[QIDX_W*slot+:QIDX_W] == QIDX_W'(que), slot_qs
        );
      end
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      next_in[port]  = count(acct_in_total[CNT_W*port+:CNT_W]);
      next_out[port] = count(acct_out_total[CNT_W*port+:CNT_W]);
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        next_in[port] += take(
            slot, slot_eff[slot] && slot_in[PIDX_W*slot+:PIDX_W] == PIDX_W'(port), slot_len
        );
        next_out[port] += take(
            slot, slot_eff[slot] && slot_out[PIDX_W*slot+:PIDX_W] == PIDX_W'(port), slot_len
        );
      end
    end
    next_us  = count(acct_in_sh_use);
    next_uh  = count(acct_hr_use);
    next_osh = count(acct_out_sh_use);
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      next_us += take(slot, slot_eff[slot], slot_gs);
      next_uh += take(slot, slot_eff[slot], slot_gh);
      next_osh += take(slot, slot_eff[slot], slot_qs);
    end

    // the releases of the batch against the counts left by the batches before it
    for (int grp = 0; grp < NUM_GROUPS; grp++) begin
      returned = -take(2, slot_eff[2] && slot_grp[GIDX_W*2+:GIDX_W] == GIDX_W'(grp), slot_gr) -
          take(3, slot_eff[3] && slot_grp[GIDX_W*3+:GIDX_W] == GIDX_W'(grp), slot_gr);
      returns_covered &= returned <= count(acct_g_res_use[CNT_W*grp+:CNT_W]);
      returned = -take(2, slot_eff[2] && slot_grp[GIDX_W*2+:GIDX_W] == GIDX_W'(grp), slot_gs) -
          take(3, slot_eff[3] && slot_grp[GIDX_W*3+:GIDX_W] == GIDX_W'(grp), slot_gs);
      returns_covered &= returned <= count(acct_g_sh_use[CNT_W*grp+:CNT_W]);
      returned = -take(2, slot_eff[2] && slot_grp[GIDX_W*2+:GIDX_W] == GIDX_W'(grp), slot_gh) -
          take(3, slot_eff[3] && slot_grp[GIDX_W*3+:GIDX_W] == GIDX_W'(grp), slot_gh);
      returns_covered &= returned <= count(acct_g_hr_use[CNT_W*grp+:CNT_W]);
    end
    for (int que = 0; que < NUM_QUEUES; que++) begin
      returned = -take(2, slot_eff[2] && slot_que[QIDX_W*2+:QIDX_W] == QIDX_W'(que), slot_qr) -
          take(3, slot_eff[3] && slot_que[QIDX_W*3+:QIDX_W] == QIDX_W'(que), slot_qr);
      returns_covered &= returned <= count(acct_q_res_use[CNT_W*que+:CNT_W]);
      returned = -take(2, slot_eff[2] && slot_que[QIDX_W*2+:QIDX_W] == QIDX_W'(que), slot_qs) -
          take(3, slot_eff[3] && slot_que[QIDX_W*3+:QIDX_W] == QIDX_W'(que), slot_qs);
      returns_covered &= returned <= count(acct_q_sh_use[CNT_W*que+:CNT_W]);
    end
  end

  // the counts the release decision reads, against the counters and the batch in S3
  localparam signed [SUM_W-1:0] ROOM_HIGH = 256;
  localparam signed [SUM_W-1:0] COUNT_MAX = 1023;

  function automatic signed [SUM_W-1:0] room(input [ROOM_W-1:0] value);
    begin
      room = {{(SUM_W - ROOM_W) {value[ROOM_W-1]}}, value};
    end
  endfunction

  function automatic signed [SUM_W-1:0] length(input [LEN_W-1:0] value);
    begin
      length = {{(SUM_W - LEN_W) {1'b0}}, value};
    end
  endfunction

  function automatic signed [SUM_W-1:0] saturated(input signed [SUM_W-1:0] value);
    begin
      saturated = (value > ROOM_HIGH) ? ROOM_HIGH : value;
    end
  endfunction

  // a count of S2 with the slots of the batch in S3 that its match bits name
  function automatic signed [SUM_W-1:0] forward(input [ROOM_W-1:0] value, input [NUM_SLOTS-1:0] hit,
                                                input [NUM_SLOTS*LEN_W-1:0] field);
    begin
      forward = room(value);
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        forward += take(slot, hit[slot], field);
      end
    end
  endfunction

  reg release_fetch;
  reg release_counts;
  reg release_forward;
  reg release_window;
  reg [1:0] release_returns;
  reg [GIDX_W-1:0] grp_at;
  reg [QIDX_W-1:0] que_at;
  reg [NUM_SLOTS-1:0] grp_match;
  reg [NUM_SLOTS-1:0] que_match;
  reg signed [SUM_W-1:0] total_gt;
  reg signed [SUM_W-1:0] total_qt;
  reg signed [SUM_W-1:0] forward_gt;
  reg signed [SUM_W-1:0] forward_gh;
  reg signed [SUM_W-1:0] forward_gs;
  reg signed [SUM_W-1:0] forward_qt;
  reg signed [SUM_W-1:0] forward_qs;
  reg signed [SUM_W-1:0] taken;
  reg shared;

  always @(*) begin
    release_fetch = 1'b1;
    release_counts = 1'b1;
    taken = '0;
    shared = 1'b0;
    release_forward = 1'b1;
    release_window = 1'b1;
    for (int lane = 0; lane < 2; lane++) begin
      // S1 prefetch
      grp_at = rel_grp_s1[GIDX_W*lane+:GIDX_W];
      que_at = rel_que_s1[QIDX_W*lane+:QIDX_W];
      release_fetch &= !rel_valid_s1[lane] || (
          fetch_gr_s1[CNT_W*lane+:CNT_W] == acct_g_res_use[CNT_W*grp_at+:CNT_W] &&
          fetch_gs_s1[CNT_W*lane+:CNT_W] == acct_g_sh_use[CNT_W*grp_at+:CNT_W] &&
          fetch_gh_s1[CNT_W*lane+:CNT_W] == acct_g_hr_use[CNT_W*grp_at+:CNT_W] &&
          fetch_qr_s1[CNT_W*lane+:CNT_W] == acct_q_res_use[CNT_W*que_at+:CNT_W] &&
          fetch_qs_s1[CNT_W*lane+:CNT_W] == acct_q_sh_use[CNT_W*que_at+:CNT_W]);

      // S2 counts, match bits and their forwarding past the batch in S3
      grp_at = rel_grp_s2[GIDX_W*lane+:GIDX_W];
      que_at = rel_que_s2[QIDX_W*lane+:QIDX_W];
      total_gt = count(acct_g_res_use[CNT_W*grp_at+:CNT_W]) +
          count(acct_g_sh_use[CNT_W*grp_at+:CNT_W]) + count(acct_g_hr_use[CNT_W*grp_at+:CNT_W]);
      total_qt = count(acct_q_res_use[CNT_W*que_at+:CNT_W]) +
          count(acct_q_sh_use[CNT_W*que_at+:CNT_W]);
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        grp_match[slot] = slot_eff[slot] && slot_grp[GIDX_W*slot+:GIDX_W] == grp_at;
        que_match[slot] = slot_eff[slot] && slot_que[QIDX_W*slot+:QIDX_W] == que_at;
      end
      forward_gt = forward(rel_cnt_gt_s2[ROOM_W*lane+:ROOM_W], rel_grp_match_s2[4*lane+:4] &
                           slot_eff, slot_len);
      forward_gh = forward(rel_cnt_gh_s2[ROOM_W*lane+:ROOM_W], rel_grp_match_s2[4*lane+:4] &
                           slot_eff, slot_gh);
      forward_gs = forward(rel_cnt_gs_s2[ROOM_W*lane+:ROOM_W], rel_grp_match_s2[4*lane+:4] &
                           slot_eff, slot_gs);
      forward_qt = forward(rel_cnt_qt_s2[ROOM_W*lane+:ROOM_W], rel_que_match_s2[4*lane+:4] &
                           slot_eff, slot_len);
      forward_qs = forward(rel_cnt_qs_s2[ROOM_W*lane+:ROOM_W], rel_que_match_s2[4*lane+:4] &
                           slot_eff, slot_qs);
      release_counts &= !rel_valid_s2[lane] || (
          (rel_malformed_s2[lane] || rel_len_s2[LEN_W*lane+:LEN_W] != 0) &&
          room(rel_cnt_gt_s2[ROOM_W*lane+:ROOM_W]) == saturated(total_gt) &&
          room(rel_cnt_gh_s2[ROOM_W*lane+:ROOM_W]) ==
              saturated(count(acct_g_hr_use[CNT_W*grp_at+:CNT_W])) &&
          room(rel_cnt_gs_s2[ROOM_W*lane+:ROOM_W]) ==
              saturated(count(acct_g_sh_use[CNT_W*grp_at+:CNT_W])) &&
          room(rel_cnt_qt_s2[ROOM_W*lane+:ROOM_W]) == saturated(total_qt) &&
          room(rel_cnt_qs_s2[ROOM_W*lane+:ROOM_W]) ==
              saturated(count(acct_q_sh_use[CNT_W*que_at+:CNT_W])) &&
          (rel_grp_match_s2[4*lane+:4] & slot_eff) == grp_match &&
          (rel_que_match_s2[4*lane+:4] & slot_eff) == que_match);

      // a forwarded count is the count after the batch less what saturation took off
      release_forward &= !rel_valid_s2[lane] || (
          forward_gt == next_gr[grp_at] + next_gs[grp_at] + next_gh[grp_at] -
              (total_gt - saturated(total_gt)) &&
          forward_gh == next_gh[grp_at] - (count(acct_g_hr_use[CNT_W*grp_at+:CNT_W]) -
              saturated(count(acct_g_hr_use[CNT_W*grp_at+:CNT_W]))) &&
          forward_gs == next_gs[grp_at] - (count(acct_g_sh_use[CNT_W*grp_at+:CNT_W]) -
              saturated(count(acct_g_sh_use[CNT_W*grp_at+:CNT_W]))) &&
          forward_qt == next_qr[que_at] + next_qs[que_at] - (total_qt - saturated(total_qt)) &&
          forward_qs == next_qs[que_at] - (count(acct_q_sh_use[CNT_W*que_at+:CNT_W]) -
              saturated(count(acct_q_sh_use[CNT_W*que_at+:CNT_W]))));

      // the input window of the release decision
      release_window &= !rel_valid_s2[lane] || rel_malformed_s2[lane] || (
          rel_len_s2[LEN_W*lane+:LEN_W] != 0 &&
          forward_gt >= 0 && forward_gt <= COUNT_MAX && forward_gh >= 0 &&
          forward_gh <= COUNT_MAX && forward_gs >= 0 && forward_gs <= COUNT_MAX &&
          forward_qt >= 0 && forward_qt <= COUNT_MAX && forward_qs >= 0 &&
          forward_qs <= COUNT_MAX && room(rel_cnt_gt_s2[ROOM_W*lane+:ROOM_W]) >= 0 &&
          room(rel_cnt_gt_s2[ROOM_W*lane+:ROOM_W]) <= ROOM_HIGH &&
          room(rel_cnt_gh_s2[ROOM_W*lane+:ROOM_W]) >= 0 &&
          room(rel_cnt_gh_s2[ROOM_W*lane+:ROOM_W]) <= ROOM_HIGH &&
          room(rel_cnt_gs_s2[ROOM_W*lane+:ROOM_W]) >= 0 &&
          room(rel_cnt_gs_s2[ROOM_W*lane+:ROOM_W]) <= ROOM_HIGH &&
          room(rel_cnt_qt_s2[ROOM_W*lane+:ROOM_W]) >= 0 &&
          room(rel_cnt_qt_s2[ROOM_W*lane+:ROOM_W]) <= ROOM_HIGH &&
          room(rel_cnt_qs_s2[ROOM_W*lane+:ROOM_W]) >= 0 &&
          room(rel_cnt_qs_s2[ROOM_W*lane+:ROOM_W]) <= ROOM_HIGH);

      // Each return of the next batch against the count after the batch in S3. Lane 1 adds
      // lane 0 where both hit one counter.
      release_returns[lane] = 1'b1;
      if (rel_eff_s2[lane]) begin
        shared = lane == 1 && rel_eff_s2[0] && rel_grp_s2[0+:GIDX_W] == rel_grp_s2[GIDX_W+:GIDX_W];
        taken = length(rel_gr_s2[LEN_W*lane+:LEN_W]) + (shared ? length(rel_gr_s2[0+:LEN_W]) : 0);
        release_returns[lane] &= taken <= next_gr[grp_at];
        taken = length(rel_gs_s2[LEN_W*lane+:LEN_W]) + (shared ? length(rel_gs_s2[0+:LEN_W]) : 0);
        release_returns[lane] &= taken <= next_gs[grp_at];
        taken = length(rel_gh_s2[LEN_W*lane+:LEN_W]) + (shared ? length(rel_gh_s2[0+:LEN_W]) : 0);
        release_returns[lane] &= taken <= next_gh[grp_at];
        shared = lane == 1 && rel_eff_s2[0] && rel_que_s2[0+:QIDX_W] == rel_que_s2[QIDX_W+:QIDX_W];
        taken = length(rel_qr_s2[LEN_W*lane+:LEN_W]) + (shared ? length(rel_qr_s2[0+:LEN_W]) : 0);
        release_returns[lane] &= taken <= next_qr[que_at];
        taken = length(rel_qs_s2[LEN_W*lane+:LEN_W]) + (shared ? length(rel_qs_s2[0+:LEN_W]) : 0);
        release_returns[lane] &= taken <= next_qs[que_at];
      end
    end

    if (rel_valid_s2 == 2'b11) begin
      release_counts &= rel_same_grp_s2 == (rel_grp_s2[0+:GIDX_W] == rel_grp_s2[GIDX_W+:GIDX_W]) &&
          rel_same_que_s2 == (rel_que_s2[0+:QIDX_W] == rel_que_s2[QIDX_W+:QIDX_W]) &&
          rel_len_pair_s2 == {1'b0, rel_len_s2[0+:LEN_W]} + {1'b0, rel_len_s2[LEN_W+:LEN_W]};
    end
  end

  a_formal_release_fetch :
  assert property (@(posedge clk) disable iff (!live) release_fetch);

  a_formal_release_counts :
  assert property (@(posedge clk) disable iff (!live) release_counts);

  a_formal_release_forward :
  assert property (@(posedge clk) disable iff (!live) release_forward);

  a_formal_release_window :
  assert property (@(posedge clk) disable iff (!live) release_window);

  a_formal_release_returns :
  assert property (@(posedge clk) disable iff (!live) release_returns == 2'b11);

  // what the counters must hold after the edge, and whether they do
  reg signed [SUM_W-1:0] want_gr  [0:NUM_GROUPS-1];
  reg signed [SUM_W-1:0] want_gs  [0:NUM_GROUPS-1];
  reg signed [SUM_W-1:0] want_gh  [0:NUM_GROUPS-1];
  reg signed [SUM_W-1:0] want_qr  [0:NUM_QUEUES-1];
  reg signed [SUM_W-1:0] want_qs  [0:NUM_QUEUES-1];
  reg signed [SUM_W-1:0] want_in  [ 0:NUM_PORTS-1];
  reg signed [SUM_W-1:0] want_out [ 0:NUM_PORTS-1];
  reg signed [SUM_W-1:0] want_us;
  reg signed [SUM_W-1:0] want_uh;
  reg signed [SUM_W-1:0] want_osh;

  always @(posedge clk) begin
    want_gr  <= next_gr;
    want_gs  <= next_gs;
    want_gh  <= next_gh;
    want_qr  <= next_qr;
    want_qs  <= next_qs;
    want_in  <= next_in;
    want_out <= next_out;
    want_us  <= next_us;
    want_uh  <= next_uh;
    want_osh <= next_osh;
  end

  reg counts_follow;
  reg counts_bounded;

  always @(*) begin
    counts_follow = count(acct_in_sh_use) == want_us && count(acct_hr_use) == want_uh &&
        count(acct_out_sh_use) == want_osh;
    counts_bounded = count(acct_in_sh_use) <= CELLS && count(acct_hr_use) <= CELLS &&
        count(acct_out_sh_use) <= CELLS;
    for (int grp = 0; grp < NUM_GROUPS; grp++) begin
      counts_follow &= count(
          acct_g_res_use[CNT_W*grp+:CNT_W]
      ) == want_gr[grp] && count(
          acct_g_sh_use[CNT_W*grp+:CNT_W]
      ) == want_gs[grp] && count(
          acct_g_hr_use[CNT_W*grp+:CNT_W]
      ) == want_gh[grp];
      counts_bounded &= count(
          acct_g_res_use[CNT_W*grp+:CNT_W]
      ) <= CELLS && count(
          acct_g_sh_use[CNT_W*grp+:CNT_W]
      ) <= CELLS && count(
          acct_g_hr_use[CNT_W*grp+:CNT_W]
      ) <= CELLS;
    end
    for (int que = 0; que < NUM_QUEUES; que++) begin
      counts_follow &= count(
          acct_q_res_use[CNT_W*que+:CNT_W]
      ) == want_qr[que] && count(
          acct_q_sh_use[CNT_W*que+:CNT_W]
      ) == want_qs[que];
      counts_bounded &= count(
          acct_q_res_use[CNT_W*que+:CNT_W]
      ) <= CELLS && count(
          acct_q_sh_use[CNT_W*que+:CNT_W]
      ) <= CELLS;
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      counts_follow &= count(
          acct_in_total[CNT_W*port+:CNT_W]
      ) == want_in[port] && count(
          acct_out_total[CNT_W*port+:CNT_W]
      ) == want_out[port];
      counts_bounded &= count(
          acct_in_total[CNT_W*port+:CNT_W]
      ) <= CELLS && count(
          acct_out_total[CNT_W*port+:CNT_W]
      ) <= CELLS;
    end
  end

  // sums of the two views, their port totals and the pools
  reg signed [SUM_W-1:0] group_cells;
  reg signed [SUM_W-1:0] queue_cells;
  reg signed [SUM_W-1:0] in_cells;
  reg signed [SUM_W-1:0] out_cells;
  reg signed [SUM_W-1:0] gs_cells;
  reg signed [SUM_W-1:0] gh_cells;
  reg signed [SUM_W-1:0] qs_cells;
  reg signed [SUM_W-1:0] port_cells;
  reg ports_equal;

  always @(*) begin
    group_cells = '0;
    queue_cells = '0;
    in_cells = '0;
    out_cells = '0;
    gs_cells = '0;
    gh_cells = '0;
    qs_cells = '0;
    ports_equal = 1'b1;
    for (int grp = 0; grp < NUM_GROUPS; grp++) begin
      group_cells += count(
          acct_g_res_use[CNT_W*grp+:CNT_W]
      ) + count(
          acct_g_sh_use[CNT_W*grp+:CNT_W]
      ) + count(
          acct_g_hr_use[CNT_W*grp+:CNT_W]
      );
      gs_cells += count(acct_g_sh_use[CNT_W*grp+:CNT_W]);
      gh_cells += count(acct_g_hr_use[CNT_W*grp+:CNT_W]);
    end
    for (int que = 0; que < NUM_QUEUES; que++) begin
      queue_cells += count(
          acct_q_res_use[CNT_W*que+:CNT_W]
      ) + count(
          acct_q_sh_use[CNT_W*que+:CNT_W]
      );
      qs_cells += count(acct_q_sh_use[CNT_W*que+:CNT_W]);
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      in_cells += count(acct_in_total[CNT_W*port+:CNT_W]);
      out_cells += count(acct_out_total[CNT_W*port+:CNT_W]);
      port_cells = '0;
      for (int prio = 0; prio < NUM_PRIOS; prio++) begin
        port_cells += count(acct_g_res_use[CNT_W*(port*NUM_PRIOS+prio)+:CNT_W]) +
            count(acct_g_sh_use[CNT_W*(port*NUM_PRIOS+prio)+:CNT_W]) +
            count(acct_g_hr_use[CNT_W*(port*NUM_PRIOS+prio)+:CNT_W]);
      end
      ports_equal &= port_cells == count(acct_in_total[CNT_W*port+:CNT_W]);
      port_cells = '0;
      for (int prio = 0; prio < NUM_PRIOS; prio++) begin
        port_cells += count(acct_q_res_use[CNT_W*(port*NUM_PRIOS+prio)+:CNT_W]) +
            count(acct_q_sh_use[CNT_W*(port*NUM_PRIOS+prio)+:CNT_W]);
      end
      ports_equal &= port_cells == count(acct_out_total[CNT_W*port+:CNT_W]);
    end
  end

  // counters follow their lanes and never leave 0 to NUM_CELLS
  a_formal_counts_follow :
  assert property (@(posedge clk) disable iff (!was_live) counts_follow);

  a_formal_counts_bounded :
  assert property (@(posedge clk) disable iff (!live) counts_bounded);

  // cells conserved
  a_formal_views_equal :
  assert property (@(posedge clk) disable iff (!live) group_cells == queue_cells);

  a_formal_in_totals_equal :
  assert property (@(posedge clk) disable iff (!live) in_cells == group_cells);

  a_formal_out_totals_equal :
  assert property (@(posedge clk) disable iff (!live) out_cells == queue_cells);

  a_formal_ports_equal :
  assert property (@(posedge clk) disable iff (!live) ports_equal);

  a_formal_pools_equal :
  assert property (@(posedge clk) disable iff (!live) gs_cells == count(
      acct_in_sh_use
  ) && gh_cells == count(
      acct_hr_use
  ) && qs_cells == count(
      acct_out_sh_use
  ));

  // no return larger than its count
  a_formal_returns_covered :
  assert property (@(posedge clk) disable iff (!live) returns_covered);

  // a release with an error and a dropped enqueue change no counter
  genvar lane;
  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_lane
      a_formal_release_rejected_whole :
      assert property (@(posedge clk) disable iff (!live)
          adm_rel_eff_s3[lane] == (adm_rel_valid_s3[lane] &&
          adm_rel_error_s3[RERR_W*lane+:RERR_W] == RERR_NONE));

      a_formal_drop_charges_nothing :
      assert property (@(posedge clk) disable iff (!live)
          adm_enq_eff_s3[lane] == (adm_vrd_valid_s3[lane] &&
          adm_vrd_reason_s3[REASON_W*lane+:REASON_W] == RSN_ADMIT));
    end
  endgenerate

  // the enqueue guarantee the formal commit-path proof assumes, with the limits of the set
  // the batch in S3 read three cycles ago
  localparam CFG_LAG = 3;

  reg [CNT_W-1:0] lag_shared_size[0:CFG_LAG-1];
  reg [CNT_W-1:0] lag_hdrm_size[0:CFG_LAG-1];
  reg [CNT_W-1:0] lag_grp_reserve[0:CFG_LAG-1][0:NUM_GROUPS-1];
  reg [CNT_W-1:0] lag_grp_hdrm_limit[0:CFG_LAG-1][0:NUM_GROUPS-1];
  reg [CNT_W-1:0] lag_que_reserve[0:CFG_LAG-1][0:NUM_QUEUES-1];
  reg [$clog2(CFG_LAG+1)-1:0] lag_filled;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lag_filled <= '0;
    end else if (lag_filled != CFG_LAG) begin
      lag_filled <= lag_filled + 1'b1;
    end
  end

  always @(posedge clk) begin
    for (int age = CFG_LAG - 1; age > 0; age--) begin
      lag_shared_size[age] <= lag_shared_size[age-1];
      lag_hdrm_size[age] <= lag_hdrm_size[age-1];
      lag_grp_reserve[age] <= lag_grp_reserve[age-1];
      lag_grp_hdrm_limit[age] <= lag_grp_hdrm_limit[age-1];
      lag_que_reserve[age] <= lag_que_reserve[age-1];
    end
    lag_shared_size[0] <= cfg_shared_size;
    lag_hdrm_size[0]   <= cfg_hdrm_size;
    for (int grp = 0; grp < NUM_GROUPS; grp++) begin
      lag_grp_reserve[0][grp] <=
          cfg_gprof_reserve[CNT_W*cfg_gsel[PROF_SEL_W*grp+:PROF_SEL_W]+:CNT_W];
      lag_grp_hdrm_limit[0][grp] <=
          cfg_gprof_hdrm_limit[CNT_W*cfg_gsel[PROF_SEL_W*grp+:PROF_SEL_W]+:CNT_W];
    end
    for (int que = 0; que < NUM_QUEUES; que++) begin
      lag_que_reserve[0][que] <=
          cfg_qprof_reserve[CNT_W*cfg_qsel[PROF_SEL_W*que+:PROF_SEL_W]+:CNT_W];
    end
  end

  function automatic signed [SUM_W-1:0] larger(input signed [SUM_W-1:0] first,
                                               input signed [SUM_W-1:0] second);
    begin
      larger = (first > second) ? first : second;
    end
  endfunction

  reg enq_split_kept;
  reg enq_charges_fit;
  reg signed [SUM_W-1:0] charged;

  always @(*) begin
    enq_split_kept = 1'b1;
    for (int lane = 0; lane < 2; lane++) begin
      enq_split_kept &= !adm_enq_eff_s3[lane] ||
          ({2'b00, adm_enq_gr_s3[LEN_W*lane+:LEN_W]} + {2'b00, adm_enq_gs_s3[LEN_W*lane+:LEN_W]} +
          {2'b00, adm_enq_gh_s3[LEN_W*lane+:LEN_W]} == {2'b00, adm_enq_len_s3[LEN_W*lane+:LEN_W]} &&
          {2'b00, adm_enq_qr_s3[LEN_W*lane+:LEN_W]} + {2'b00, adm_enq_qs_s3[LEN_W*lane+:LEN_W]} ==
          {2'b00, adm_enq_len_s3[LEN_W*lane+:LEN_W]});
    end

    charged = count(acct_in_sh_use) + take(0, slot_eff[0], slot_gs) + take(1, slot_eff[1], slot_gs);
    enq_charges_fit = charged <= larger(count(acct_in_sh_use), count(lag_shared_size[CFG_LAG-1]));
    charged = count(acct_hr_use) + take(0, slot_eff[0], slot_gh) + take(1, slot_eff[1], slot_gh);
    enq_charges_fit &= charged <= larger(count(acct_hr_use), count(lag_hdrm_size[CFG_LAG-1]));
    for (int grp = 0; grp < NUM_GROUPS; grp++) begin
      charged = count(acct_g_res_use[CNT_W*grp+:CNT_W]) +
          take(0, slot_eff[0] && slot_grp[0+:GIDX_W] == GIDX_W'(grp), slot_gr) +
          take(1, slot_eff[1] && slot_grp[GIDX_W+:GIDX_W] == GIDX_W'(grp), slot_gr);
      enq_charges_fit &= charged <= larger(
          count(acct_g_res_use[CNT_W*grp+:CNT_W]), count(lag_grp_reserve[CFG_LAG-1][grp])
      );
      charged = count(acct_g_hr_use[CNT_W*grp+:CNT_W]) +
          take(0, slot_eff[0] && slot_grp[0+:GIDX_W] == GIDX_W'(grp), slot_gh) +
          take(1, slot_eff[1] && slot_grp[GIDX_W+:GIDX_W] == GIDX_W'(grp), slot_gh);
      enq_charges_fit &= charged <= larger(
          count(acct_g_hr_use[CNT_W*grp+:CNT_W]), count(lag_grp_hdrm_limit[CFG_LAG-1][grp])
      );
    end
    for (int que = 0; que < NUM_QUEUES; que++) begin
      charged = count(acct_q_res_use[CNT_W*que+:CNT_W]) +
          take(0, slot_eff[0] && slot_que[0+:QIDX_W] == QIDX_W'(que), slot_qr) +
          take(1, slot_eff[1] && slot_que[QIDX_W+:QIDX_W] == QIDX_W'(que), slot_qr);
      enq_charges_fit &= charged <= larger(
          count(acct_q_res_use[CNT_W*que+:CNT_W]), count(lag_que_reserve[CFG_LAG-1][que])
      );
    end
  end

  a_formal_enqueue_split :
  assert property (@(posedge clk) disable iff (!live) enq_split_kept);

  a_formal_enqueue_fits :
  assert property (@(posedge clk) disable iff (!(live && lag_filled == CFG_LAG)) enq_charges_fit);

endmodule

bind bv_commit bv_formal_commit_props #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_PRIOS(NUM_PRIOS),
    .NUM_CELLS(NUM_CELLS)
) u_formal_commit_props (
    .clk                 (clk),
    .rst_n               (rst_n),
    .cfg_shared_size     (cfg_shared_size),
    .cfg_hdrm_size       (cfg_hdrm_size),
    .cfg_gprof_reserve   (cfg_gprof_reserve),
    .cfg_gprof_hdrm_limit(cfg_gprof_hdrm_limit),
    .cfg_qprof_reserve   (cfg_qprof_reserve),
    .cfg_gsel            (cfg_gsel),
    .cfg_qsel            (cfg_qsel),
    .adm_vrd_valid_s3    (adm_vrd_valid_s3),
    .adm_vrd_reason_s3   (adm_vrd_reason_s3),
    .adm_rel_valid_s3    (adm_rel_valid_s3),
    .adm_rel_error_s3    (adm_rel_error_s3),
    .adm_enq_eff_s3      (adm_enq_eff_s3),
    .adm_enq_grp_s3      (adm_enq_grp_s3),
    .adm_enq_que_s3      (adm_enq_que_s3),
    .adm_enq_in_port_s3  (adm_enq_in_port_s3),
    .adm_enq_out_port_s3 (adm_enq_out_port_s3),
    .adm_enq_len_s3      (adm_enq_len_s3),
    .adm_enq_gr_s3       (adm_enq_gr_s3),
    .adm_enq_gs_s3       (adm_enq_gs_s3),
    .adm_enq_gh_s3       (adm_enq_gh_s3),
    .adm_enq_qr_s3       (adm_enq_qr_s3),
    .adm_enq_qs_s3       (adm_enq_qs_s3),
    .adm_rel_eff_s3      (adm_rel_eff_s3),
    .adm_rel_grp_s3      (adm_rel_grp_s3),
    .adm_rel_que_s3      (adm_rel_que_s3),
    .adm_rel_in_port_s3  (adm_rel_in_port_s3),
    .adm_rel_out_port_s3 (adm_rel_out_port_s3),
    .adm_rel_len_s3      (adm_rel_len_s3),
    .adm_rel_gr_s3       (adm_rel_gr_s3),
    .adm_rel_gs_s3       (adm_rel_gs_s3),
    .adm_rel_gh_s3       (adm_rel_gh_s3),
    .adm_rel_qr_s3       (adm_rel_qr_s3),
    .adm_rel_qs_s3       (adm_rel_qs_s3),
    .acct_g_res_use      (acct_g_res_use),
    .acct_g_sh_use       (acct_g_sh_use),
    .acct_g_hr_use       (acct_g_hr_use),
    .acct_q_res_use      (acct_q_res_use),
    .acct_q_sh_use       (acct_q_sh_use),
    .acct_in_total       (acct_in_total),
    .acct_out_total      (acct_out_total),
    .acct_in_sh_use      (acct_in_sh_use),
    .acct_out_sh_use     (acct_out_sh_use),
    .acct_hr_use         (acct_hr_use),
    .rel_valid_s1        (u_adm.rel_valid_s1),
    .rel_grp_s1          (u_adm.rel_grp_s1),
    .rel_que_s1          (u_adm.rel_que_s1),
    .fetch_gr_s1         (u_acct.rel_gr_s1),
    .fetch_gs_s1         (u_acct.rel_gs_s1),
    .fetch_gh_s1         (u_acct.rel_gh_s1),
    .fetch_qr_s1         (u_acct.rel_qr_s1),
    .fetch_qs_s1         (u_acct.rel_qs_s1),
    .rel_valid_s2        (u_adm.rel_valid_s2),
    .rel_malformed_s2    (u_adm.rel_malformed_s2),
    .rel_len_s2          (u_adm.rel_len_s2),
    .rel_grp_s2          (u_adm.rel_grp_s2),
    .rel_que_s2          (u_adm.rel_que_s2),
    .rel_cnt_gt_s2       (u_adm.rel_cnt_gt_s2),
    .rel_cnt_gh_s2       (u_adm.rel_cnt_gh_s2),
    .rel_cnt_gs_s2       (u_adm.rel_cnt_gs_s2),
    .rel_cnt_qt_s2       (u_adm.rel_cnt_qt_s2),
    .rel_cnt_qs_s2       (u_adm.rel_cnt_qs_s2),
    .rel_grp_match_s2    (u_adm.rel_grp_match_s2),
    .rel_que_match_s2    (u_adm.rel_que_match_s2),
    .rel_same_grp_s2     (u_adm.rel_same_grp_s2),
    .rel_same_que_s2     (u_adm.rel_same_que_s2),
    .rel_len_pair_s2     (u_adm.rel_len_pair_s2),
    .rel_eff_s2          (adm_rel_eff_s2),
    .rel_gr_s2           (u_adm.rel_gr_s2),
    .rel_gs_s2           (u_adm.rel_gs_s2),
    .rel_gh_s2           (u_adm.rel_gh_s2),
    .rel_qr_s2           (u_adm.rel_qr_s2),
    .rel_qs_s2           (u_adm.rel_qs_s2)
);
