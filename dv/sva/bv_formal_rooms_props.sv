module bv_formal_rooms_props #(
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
    adm_enq_eff_s3,
    adm_enq_grp_s3,
    adm_enq_que_s3,
    adm_enq_gr_s3,
    adm_enq_gs_s3,
    adm_enq_gh_s3,
    adm_enq_qr_s3,
    adm_rel_eff_s3,
    adm_rel_grp_s3,
    adm_rel_que_s3,
    adm_rel_gr_s3,
    adm_rel_gs_s3,
    adm_rel_gh_s3,
    adm_rel_qr_s3,
    acct_g_res_use,
    acct_g_hr_use,
    acct_q_res_use,
    acct_in_sh_use,
    acct_hr_use,
    enq_live_s2,
    enq_grp_s2,
    enq_que_s2,
    enq_room_gr_s2,
    enq_room_gh_s2,
    enq_room_qr_s2,
    pool_room_us_s2,
    pool_room_uh_s2,
    enq_grp_match_s2,
    enq_que_match_s2,
    enq_same_grp_s2,
    enq_same_que_s2,
    prev_enq_eff,
    prev_enq_gr,
    prev_enq_gs,
    prev_enq_gh,
    prev_enq_qr,
    prev_rel_eff,
    prev_rel_gr,
    prev_rel_gs,
    prev_rel_gh,
    prev_rel_qr
);

  // shared include, most of its constants belong to other units
  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_widths.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ROOM_W = 13;
  localparam VAL_W = CNT_W + 8;
  localparam CFG_LAG = 2;
  localparam NUM_SLOTS = 4;

  // one batch charges at most two full lengths, so a room this large never binds
  localparam signed [VAL_W-1:0] ROOM_UNBOUND = 2 * (2 ** LEN_W - 1) + 4;

  input wire clk;
  input wire rst_n;
  input wire [CNT_W-1:0] cfg_shared_size;
  input wire [CNT_W-1:0] cfg_hdrm_size;
  input wire [NUM_GPROF*CNT_W-1:0] cfg_gprof_reserve;
  input wire [NUM_GPROF*CNT_W-1:0] cfg_gprof_hdrm_limit;
  input wire [NUM_QPROF*CNT_W-1:0] cfg_qprof_reserve;
  input wire [NUM_GROUPS*PROF_SEL_W-1:0] cfg_gsel;
  input wire [NUM_QUEUES*PROF_SEL_W-1:0] cfg_qsel;
  input wire [1:0] adm_enq_eff_s3;
  input wire [2*GIDX_W-1:0] adm_enq_grp_s3;
  input wire [2*QIDX_W-1:0] adm_enq_que_s3;
  input wire [2*LEN_W-1:0] adm_enq_gr_s3;
  input wire [2*LEN_W-1:0] adm_enq_gs_s3;
  input wire [2*LEN_W-1:0] adm_enq_gh_s3;
  input wire [2*LEN_W-1:0] adm_enq_qr_s3;
  input wire [1:0] adm_rel_eff_s3;
  input wire [2*GIDX_W-1:0] adm_rel_grp_s3;
  input wire [2*QIDX_W-1:0] adm_rel_que_s3;
  input wire [2*LEN_W-1:0] adm_rel_gr_s3;
  input wire [2*LEN_W-1:0] adm_rel_gs_s3;
  input wire [2*LEN_W-1:0] adm_rel_gh_s3;
  input wire [2*LEN_W-1:0] adm_rel_qr_s3;
  input wire [NUM_GROUPS*CNT_W-1:0] acct_g_res_use;
  input wire [NUM_GROUPS*CNT_W-1:0] acct_g_hr_use;
  input wire [NUM_QUEUES*CNT_W-1:0] acct_q_res_use;
  input wire [CNT_W-1:0] acct_in_sh_use;
  input wire [CNT_W-1:0] acct_hr_use;
  input wire [1:0] enq_live_s2;
  input wire [2*GIDX_W-1:0] enq_grp_s2;
  input wire [2*QIDX_W-1:0] enq_que_s2;
  input wire [2*ROOM_W-1:0] enq_room_gr_s2;
  input wire [2*ROOM_W-1:0] enq_room_gh_s2;
  input wire [2*ROOM_W-1:0] enq_room_qr_s2;
  input wire [ROOM_W-1:0] pool_room_us_s2;
  input wire [ROOM_W-1:0] pool_room_uh_s2;
  input wire [7:0] enq_grp_match_s2;
  input wire [7:0] enq_que_match_s2;
  input wire enq_same_grp_s2;
  input wire enq_same_que_s2;
  input wire [1:0] prev_enq_eff;
  input wire [2*LEN_W-1:0] prev_enq_gr;
  input wire [2*LEN_W-1:0] prev_enq_gs;
  input wire [2*LEN_W-1:0] prev_enq_gh;
  input wire [2*LEN_W-1:0] prev_enq_qr;
  input wire [1:0] prev_rel_eff;
  input wire [2*LEN_W-1:0] prev_rel_gr;
  input wire [2*LEN_W-1:0] prev_rel_gs;
  input wire [2*LEN_W-1:0] prev_rel_gh;
  input wire [2*LEN_W-1:0] prev_rel_qr;

  function automatic [VAL_W-1:0] wide;
    input [CNT_W-1:0] value;
    begin
      wide = {{(VAL_W - CNT_W) {1'b0}}, value};
    end
  endfunction

  function automatic [VAL_W-1:0] cells;
    input [LEN_W-1:0] value;
    input enable;
    begin
      cells = enable ? {{(VAL_W - LEN_W) {1'b0}}, value} : {VAL_W{1'b0}};
    end
  endfunction

  // configuration the batch in S2 read at S0
  reg [CNT_W-1:0] shared_size_s2;
  reg [CNT_W-1:0] hdrm_size_s2;
  reg [NUM_GPROF*CNT_W-1:0] gprof_reserve_s2;
  reg [NUM_GPROF*CNT_W-1:0] gprof_hdrm_limit_s2;
  reg [NUM_QPROF*CNT_W-1:0] qprof_reserve_s2;
  reg [NUM_GROUPS*PROF_SEL_W-1:0] gsel_s2;
  reg [NUM_QUEUES*PROF_SEL_W-1:0] qsel_s2;
  reg [CNT_W-1:0] shared_size_s1;
  reg [CNT_W-1:0] hdrm_size_s1;
  reg [NUM_GPROF*CNT_W-1:0] gprof_reserve_s1;
  reg [NUM_GPROF*CNT_W-1:0] gprof_hdrm_limit_s1;
  reg [NUM_QPROF*CNT_W-1:0] qprof_reserve_s1;
  reg [NUM_GROUPS*PROF_SEL_W-1:0] gsel_s1;
  reg [NUM_QUEUES*PROF_SEL_W-1:0] qsel_s1;

  always @(posedge clk) begin
    shared_size_s1 <= cfg_shared_size;
    hdrm_size_s1 <= cfg_hdrm_size;
    gprof_reserve_s1 <= cfg_gprof_reserve;
    gprof_hdrm_limit_s1 <= cfg_gprof_hdrm_limit;
    qprof_reserve_s1 <= cfg_qprof_reserve;
    gsel_s1 <= cfg_gsel;
    qsel_s1 <= cfg_qsel;
    shared_size_s2 <= shared_size_s1;
    hdrm_size_s2 <= hdrm_size_s1;
    gprof_reserve_s2 <= gprof_reserve_s1;
    gprof_hdrm_limit_s2 <= gprof_hdrm_limit_s1;
    qprof_reserve_s2 <= qprof_reserve_s1;
    gsel_s2 <= gsel_s1;
    qsel_s2 <= qsel_s1;
  end

  // batch in S3, ordered {rel1, rel0, enq1, enq0}
  wire [NUM_SLOTS-1:0] slot_eff = {adm_rel_eff_s3, adm_enq_eff_s3};
  wire [NUM_SLOTS*GIDX_W-1:0] slot_grp = {adm_rel_grp_s3, adm_enq_grp_s3};
  wire [NUM_SLOTS*QIDX_W-1:0] slot_que = {adm_rel_que_s3, adm_enq_que_s3};
  wire [NUM_SLOTS*LEN_W-1:0] slot_gr = {adm_rel_gr_s3, adm_enq_gr_s3};
  wire [NUM_SLOTS*LEN_W-1:0] slot_gs = {adm_rel_gs_s3, adm_enq_gs_s3};
  wire [NUM_SLOTS*LEN_W-1:0] slot_gh = {adm_rel_gh_s3, adm_enq_gh_s3};
  wire [NUM_SLOTS*LEN_W-1:0] slot_qr = {adm_rel_qr_s3, adm_enq_qr_s3};

  // the same batch as bv_adm_enq receives it for forwarding
  wire [NUM_SLOTS-1:0] prev_eff = {prev_rel_eff, prev_enq_eff};
  wire [NUM_SLOTS*LEN_W-1:0] prev_gr = {prev_rel_gr, prev_enq_gr};
  wire [NUM_SLOTS*LEN_W-1:0] prev_gs = {prev_rel_gs, prev_enq_gs};
  wire [NUM_SLOTS*LEN_W-1:0] prev_gh = {prev_rel_gh, prev_enq_gh};
  wire [NUM_SLOTS*LEN_W-1:0] prev_qr = {prev_rel_qr, prev_enq_qr};

  // charges less returns of the slots that hit, without wrapping
  function automatic [VAL_W-1:0] change;
    input [NUM_SLOTS-1:0] hit;
    input [NUM_SLOTS*LEN_W-1:0] field;
    begin
      change = cells(field[0+:LEN_W], hit[0]) + cells(field[LEN_W+:LEN_W], hit[1]) -
          cells(field[2*LEN_W+:LEN_W], hit[2]) - cells(field[3*LEN_W+:LEN_W], hit[3]);
    end
  endfunction

  function automatic [NUM_SLOTS-1:0] grp_hits;
    input [GIDX_W-1:0] grp;
    begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        grp_hits[slot] = slot_eff[slot] && slot_grp[GIDX_W*slot+:GIDX_W] == grp;
      end
    end
  endfunction

  function automatic [NUM_SLOTS-1:0] que_hits;
    input [QIDX_W-1:0] que;
    begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        que_hits[slot] = slot_eff[slot] && slot_que[QIDX_W*slot+:QIDX_W] == que;
      end
    end
  endfunction

  // room plus the returns and less the charges of the batch that its match bits name
  function automatic [VAL_W-1:0] forward;
    input [ROOM_W-1:0] room;
    input [NUM_SLOTS-1:0] hit;
    input [NUM_SLOTS*LEN_W-1:0] field;
    begin
      forward = {{(VAL_W - ROOM_W) {room[ROOM_W-1]}}, room} - change(hit, field);
    end
  endfunction

  // the exact room, or a saturated one on the safe side
  function automatic agrees;
    input [VAL_W-1:0] room;
    input [CNT_W-1:0] limit;
    input [VAL_W-1:0] count;
    reg signed [VAL_W-1:0] exact;
    begin
      exact = $signed(wide(limit)) - $signed(count);
      agrees = $signed(room) == exact || ($signed(room) < 0 && exact < $signed(room)) ||
          ($signed(room) >= ROOM_UNBOUND && $signed(room) < exact);
    end
  endfunction

  // pool use the batch meets in S3, from the pool at its S1 cycle
  reg [VAL_W-1:0] carried_us;
  reg [VAL_W-1:0] carried_uh;

  always @(posedge clk) begin
    carried_us <= wide(acct_in_sh_use) + change(slot_eff, slot_gs);
    carried_uh <= wide(acct_hr_use) + change(slot_eff, slot_gh);
  end

  reg [VAL_W-1:0] room_gr[0:1];
  reg [VAL_W-1:0] room_gh[0:1];
  reg [VAL_W-1:0] room_qr[0:1];
  reg [VAL_W-1:0] room_us;
  reg [VAL_W-1:0] room_uh;
  reg [PROF_SEL_W-1:0] profile;
  reg lanes_agree;
  reg pools_agree;
  reg pairs_agree;

  always @(*) begin
    room_us = forward(pool_room_us_s2, prev_eff, prev_gs);
    room_uh = forward(pool_room_uh_s2, prev_eff, prev_gh);
    pools_agree = enq_live_s2 == 2'b00 || (agrees(
        room_us, shared_size_s2, carried_us + change(slot_eff, slot_gs)
    ) && agrees(
        room_uh, hdrm_size_s2, carried_uh + change(slot_eff, slot_gh)
    ));

    lanes_agree = 1'b1;
    profile = {PROF_SEL_W{1'b0}};
    for (int lane = 0; lane < 2; lane++) begin
      room_gr[lane] = forward(
          enq_room_gr_s2[ROOM_W*lane+:ROOM_W], enq_grp_match_s2[4*lane+:4] & prev_eff, prev_gr
      );
      room_gh[lane] = forward(
          enq_room_gh_s2[ROOM_W*lane+:ROOM_W], enq_grp_match_s2[4*lane+:4] & prev_eff, prev_gh
      );
      room_qr[lane] = forward(
          enq_room_qr_s2[ROOM_W*lane+:ROOM_W], enq_que_match_s2[4*lane+:4] & prev_eff, prev_qr
      );
      if (enq_live_s2[lane]) begin
        profile = gsel_s2[PROF_SEL_W*enq_grp_s2[GIDX_W*lane+:GIDX_W]+:PROF_SEL_W];
        lanes_agree = lanes_agree && agrees(
            room_gr[lane],
            gprof_reserve_s2[CNT_W*profile+:CNT_W],
            wide(acct_g_res_use[CNT_W*enq_grp_s2[GIDX_W*lane+:GIDX_W]+:CNT_W]) +
                change(grp_hits(enq_grp_s2[GIDX_W*lane+:GIDX_W]), slot_gr)
        ) && agrees(
            room_gh[lane],
            gprof_hdrm_limit_s2[CNT_W*profile+:CNT_W],
            wide(acct_g_hr_use[CNT_W*enq_grp_s2[GIDX_W*lane+:GIDX_W]+:CNT_W]) +
                change(grp_hits(enq_grp_s2[GIDX_W*lane+:GIDX_W]), slot_gh)
        );
        profile = qsel_s2[PROF_SEL_W*enq_que_s2[QIDX_W*lane+:QIDX_W]+:PROF_SEL_W];
        lanes_agree = lanes_agree && agrees(
            room_qr[lane],
            qprof_reserve_s2[CNT_W*profile+:CNT_W],
            wide(acct_q_res_use[CNT_W*enq_que_s2[QIDX_W*lane+:QIDX_W]+:CNT_W]) +
                change(que_hits(enq_que_s2[QIDX_W*lane+:QIDX_W]), slot_qr)
        );
      end
    end

    // two live lanes of one group or queue are flagged as such and given one room
    pairs_agree = enq_live_s2 != 2'b11 || (
        enq_same_grp_s2 == (enq_grp_s2[0+:GIDX_W] == enq_grp_s2[GIDX_W+:GIDX_W]) &&
        enq_same_que_s2 == (enq_que_s2[0+:QIDX_W] == enq_que_s2[QIDX_W+:QIDX_W]) &&
        (!enq_same_grp_s2 || (room_gr[0] == room_gr[1] && room_gh[0] == room_gh[1])) &&
        (!enq_same_que_s2 || room_qr[0] == room_qr[1]));
  end

  // the history fills two cycles after reset, before any batch reaches S2.
  // flops start random in simulation, so nothing is checked before a reset.
  reg reset_seen;
  reg [1:0] lag_filled;

  initial reset_seen = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
      lag_filled <= 2'd0;
    end else if (lag_filled != CFG_LAG) begin
      lag_filled <= lag_filled + 1'b1;
    end
  end

  wire live = rst_n && reset_seen && lag_filled == CFG_LAG;

  a_formal_rooms_lanes :
  assert property (@(posedge clk) disable iff (!live) lanes_agree);

  a_formal_rooms_pools :
  assert property (@(posedge clk) disable iff (!live) pools_agree);

  a_formal_rooms_pairs :
  assert property (@(posedge clk) disable iff (!live) pairs_agree);

endmodule

bind bv_commit bv_formal_rooms_props #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_PRIOS(NUM_PRIOS),
    .NUM_CELLS(NUM_CELLS)
) u_formal_rooms_props (
    .clk                 (clk),
    .rst_n               (rst_n),
    .cfg_shared_size     (cfg_shared_size),
    .cfg_hdrm_size       (cfg_hdrm_size),
    .cfg_gprof_reserve   (cfg_gprof_reserve),
    .cfg_gprof_hdrm_limit(cfg_gprof_hdrm_limit),
    .cfg_qprof_reserve   (cfg_qprof_reserve),
    .cfg_gsel            (cfg_gsel),
    .cfg_qsel            (cfg_qsel),
    .adm_enq_eff_s3      (adm_enq_eff_s3),
    .adm_enq_grp_s3      (adm_enq_grp_s3),
    .adm_enq_que_s3      (adm_enq_que_s3),
    .adm_enq_gr_s3       (adm_enq_gr_s3),
    .adm_enq_gs_s3       (adm_enq_gs_s3),
    .adm_enq_gh_s3       (adm_enq_gh_s3),
    .adm_enq_qr_s3       (adm_enq_qr_s3),
    .adm_rel_eff_s3      (adm_rel_eff_s3),
    .adm_rel_grp_s3      (adm_rel_grp_s3),
    .adm_rel_que_s3      (adm_rel_que_s3),
    .adm_rel_gr_s3       (adm_rel_gr_s3),
    .adm_rel_gs_s3       (adm_rel_gs_s3),
    .adm_rel_gh_s3       (adm_rel_gh_s3),
    .adm_rel_qr_s3       (adm_rel_qr_s3),
    .acct_g_res_use      (acct_g_res_use),
    .acct_g_hr_use       (acct_g_hr_use),
    .acct_q_res_use      (acct_q_res_use),
    .acct_in_sh_use      (acct_in_sh_use),
    .acct_hr_use         (acct_hr_use),
    .enq_live_s2         (u_adm.enq_live_s2),
    .enq_grp_s2          (u_adm.enq_grp_s2),
    .enq_que_s2          (u_adm.enq_que_s2),
    .enq_room_gr_s2      (u_adm.enq_room_gr_s2),
    .enq_room_gh_s2      (u_adm.enq_room_gh_s2),
    .enq_room_qr_s2      (u_adm.enq_room_qr_s2),
    .pool_room_us_s2     (u_adm.pool_room_us_s2),
    .pool_room_uh_s2     (u_adm.pool_room_uh_s2),
    .enq_grp_match_s2    (u_adm.enq_grp_match_s2),
    .enq_que_match_s2    (u_adm.enq_que_match_s2),
    .enq_same_grp_s2     (u_adm.enq_same_grp_s2),
    .enq_same_que_s2     (u_adm.enq_same_que_s2),
    .prev_enq_eff        (u_adm.u_enq.prev_enq_eff),
    .prev_enq_gr         (u_adm.u_enq.prev_enq_gr),
    .prev_enq_gs         (u_adm.u_enq.prev_enq_gs),
    .prev_enq_gh         (u_adm.u_enq.prev_enq_gh),
    .prev_enq_qr         (u_adm.u_enq.prev_enq_qr),
    .prev_rel_eff        (u_adm.u_enq.prev_rel_eff),
    .prev_rel_gr         (u_adm.u_enq.prev_rel_gr),
    .prev_rel_gs         (u_adm.u_enq.prev_rel_gs),
    .prev_rel_gh         (u_adm.u_enq.prev_rel_gh),
    .prev_rel_qr         (u_adm.u_enq.prev_rel_qr)
);
