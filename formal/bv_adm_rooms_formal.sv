module bv_adm_rooms_formal (
    clk,
    rst_n,
    cfg_shared_size,
    cfg_hdrm_size,
    cfg_gprof_reserve,
    cfg_gprof_hdrm_limit,
    cfg_qprof_reserve,
    cfg_gsel,
    cfg_qsel
);

  localparam NUM_PORTS = 2;
  localparam NUM_PRIOS = 2;
  localparam NUM_CELLS = 32;
  localparam ROOM_W = 13;
  localparam VAL_W = 16;

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_widths.vh"
  /* verilator lint_on UNUSEDPARAM */

  // a batch in S2 read its configuration this many cycles ago
  localparam CFG_LAG = 2;
  localparam NUM_SLOTS = 4;

  input wire clk;
  input wire rst_n;
  input wire [CNT_W-1:0] cfg_shared_size;
  input wire [CNT_W-1:0] cfg_hdrm_size;
  input wire [NUM_GPROF*CNT_W-1:0] cfg_gprof_reserve;
  input wire [NUM_GPROF*CNT_W-1:0] cfg_gprof_hdrm_limit;
  input wire [NUM_QPROF*CNT_W-1:0] cfg_qprof_reserve;
  input wire [NUM_GROUPS*PROF_SEL_W-1:0] cfg_gsel;
  input wire [NUM_QUEUES*PROF_SEL_W-1:0] cfg_qsel;

  wire [NUM_GROUPS*CNT_W-1:0] acct_g_res_use;
  wire [NUM_GROUPS*CNT_W-1:0] acct_g_hr_use;
  wire [NUM_QUEUES*CNT_W-1:0] acct_q_res_use;
  wire [CNT_W-1:0] acct_in_sh_use;
  wire [CNT_W-1:0] acct_hr_use;

  // requests, the other profile fields and the outputs are left open and driven freely
  bv_commit #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PRIOS(NUM_PRIOS),
      .NUM_CELLS(NUM_CELLS)
  ) u_commit (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_shared_size     (cfg_shared_size),
      .cfg_hdrm_size       (cfg_hdrm_size),
      .cfg_gprof_reserve   (cfg_gprof_reserve),
      .cfg_gprof_hdrm_limit(cfg_gprof_hdrm_limit),
      .cfg_qprof_reserve   (cfg_qprof_reserve),
      .cfg_gsel            (cfg_gsel),
      .cfg_qsel            (cfg_qsel),
      .acct_g_res_use      (acct_g_res_use),
      .acct_g_hr_use       (acct_g_hr_use),
      .acct_q_res_use      (acct_q_res_use),
      .acct_in_sh_use      (acct_in_sh_use),
      .acct_hr_use         (acct_hr_use)
  );

  // reset in the first cycle only
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    assume (rst_n == started);
  end

  // limits of the active set, per group and queue
  wire [NUM_GROUPS*CNT_W-1:0] grp_reserve;
  wire [NUM_GROUPS*CNT_W-1:0] grp_hdrm_limit;
  wire [NUM_QUEUES*CNT_W-1:0] que_reserve;

  genvar index;

  generate
    for (index = 0; index < NUM_GROUPS; index = index + 1) begin : g_grp_limit
      wire [PROF_SEL_W-1:0] profile = cfg_gsel[PROF_SEL_W*index+:PROF_SEL_W];
      assign grp_reserve[CNT_W*index+:CNT_W] = cfg_gprof_reserve[CNT_W*profile+:CNT_W];
      assign grp_hdrm_limit[CNT_W*index+:CNT_W] = cfg_gprof_hdrm_limit[CNT_W*profile+:CNT_W];
    end

    for (index = 0; index < NUM_QUEUES; index = index + 1) begin : g_que_limit
      wire [PROF_SEL_W-1:0] profile = cfg_qsel[PROF_SEL_W*index+:PROF_SEL_W];
      assign que_reserve[CNT_W*index+:CNT_W] = cfg_qprof_reserve[CNT_W*profile+:CNT_W];
    end
  endgenerate

  // the same limits one and two cycles ago, for the batches in S1 and S2
  reg [CFG_LAG*CNT_W-1:0] past_shared_size;
  reg [CFG_LAG*CNT_W-1:0] past_hdrm_size;
  reg [CFG_LAG*NUM_GROUPS*CNT_W-1:0] past_grp_reserve;
  reg [CFG_LAG*NUM_GROUPS*CNT_W-1:0] past_grp_hdrm_limit;
  reg [CFG_LAG*NUM_QUEUES*CNT_W-1:0] past_que_reserve;

  always @(posedge clk) begin
    past_shared_size <= {past_shared_size[0+:CNT_W], cfg_shared_size};
    past_hdrm_size <= {past_hdrm_size[0+:CNT_W], cfg_hdrm_size};
    past_grp_reserve <= {past_grp_reserve[0+:NUM_GROUPS*CNT_W], grp_reserve};
    past_grp_hdrm_limit <= {past_grp_hdrm_limit[0+:NUM_GROUPS*CNT_W], grp_hdrm_limit};
    past_que_reserve <= {past_que_reserve[0+:NUM_QUEUES*CNT_W], que_reserve};
  end

  function automatic [CNT_W-1:0] count_at;
    input [NUM_GROUPS*CNT_W-1:0] bus;
    input [GIDX_W-1:0] index;
    begin
      count_at = bus[CNT_W*index+:CNT_W];
    end
  endfunction

  function automatic [CNT_W-1:0] limit_at;
    input [CFG_LAG*NUM_GROUPS*CNT_W-1:0] past;
    input integer age;
    input [GIDX_W-1:0] index;
    begin
      limit_at = past[NUM_GROUPS*CNT_W*(age-1)+CNT_W*index+:CNT_W];
    end
  endfunction

  function automatic [VAL_W-1:0] wide;
    input [CNT_W-1:0] value;
    begin
      wide = {{(VAL_W - CNT_W) {1'b0}}, value};
    end
  endfunction

  // batch in S3, the one the counters take at the next edge, ordered {rel1, rel0, enq1, enq0}
  wire [NUM_SLOTS-1:0] slot_eff = {u_commit.adm_rel_eff_s3, u_commit.adm_enq_eff_s3};
  wire [NUM_SLOTS*GIDX_W-1:0] slot_grp = {u_commit.adm_rel_grp_s3, u_commit.adm_enq_grp_s3};
  wire [NUM_SLOTS*QIDX_W-1:0] slot_que = {u_commit.adm_rel_que_s3, u_commit.adm_enq_que_s3};
  wire [NUM_SLOTS*LEN_W-1:0] slot_gr = {u_commit.adm_rel_gr_s3, u_commit.adm_enq_gr_s3};
  wire [NUM_SLOTS*LEN_W-1:0] slot_gs = {u_commit.adm_rel_gs_s3, u_commit.adm_enq_gs_s3};
  wire [NUM_SLOTS*LEN_W-1:0] slot_gh = {u_commit.adm_rel_gh_s3, u_commit.adm_enq_gh_s3};
  wire [NUM_SLOTS*LEN_W-1:0] slot_qr = {u_commit.adm_rel_qr_s3, u_commit.adm_enq_qr_s3};

  // change the batch in S3 makes to one counter, charges less returns, without wrapping
  function automatic [VAL_W-1:0] change;
    input [NUM_SLOTS-1:0] hit;
    input [NUM_SLOTS*LEN_W-1:0] field;
    reg [VAL_W-1:0] cells;
    begin
      change = {VAL_W{1'b0}};
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        cells = hit[slot] ? {{(VAL_W - LEN_W) {1'b0}}, field[LEN_W*slot+:LEN_W]} : {VAL_W{1'b0}};
        change = (slot < 2) ? change + cells : change - cells;
      end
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

  // Pool use a batch in S2 meets in S3: the pool at its S1 cycle plus the changes of the two
  // batches ahead of it, none of them wrapped. S1 took the first change as a 13-bit delta.
  wire [VAL_W-1:0] change_us = change(slot_eff, slot_gs);
  wire [VAL_W-1:0] change_uh = change(slot_eff, slot_gh);
  reg  [VAL_W-1:0] carried_us;
  reg  [VAL_W-1:0] carried_uh;

  always @(posedge clk) begin
    carried_us <= rst_n ? wide(acct_in_sh_use) + change_us : {VAL_W{1'b0}};
    carried_uh <= rst_n ? wide(acct_hr_use) + change_uh : {VAL_W{1'b0}};
  end

  // operands of the batch in S2, where bv_adm_enq is cut
  wire [1:0] enq_live_s2 = u_commit.u_adm.u_enq.enq_live_s2;
  wire [2*GIDX_W-1:0] enq_grp_s2 = u_commit.u_adm.u_operands.enq_grp_s2;
  wire [2*QIDX_W-1:0] enq_que_s2 = u_commit.u_adm.u_operands.enq_que_s2;

  // limits the batch read at S0 and counts it meets in S3, per lane
  reg [2*CNT_W-1:0] limit_gr;
  reg [2*CNT_W-1:0] limit_gh;
  reg [2*CNT_W-1:0] limit_qr;
  reg [2*VAL_W-1:0] count_gr;
  reg [2*VAL_W-1:0] count_gh;
  reg [2*VAL_W-1:0] count_qr;

  always @(*) begin
    for (int lane = 0; lane < 2; lane++) begin
      limit_gr[CNT_W*lane+:CNT_W] = limit_at(
          past_grp_reserve, CFG_LAG, enq_grp_s2[GIDX_W*lane+:GIDX_W]
      );
      limit_gh[CNT_W*lane+:CNT_W] = limit_at(
          past_grp_hdrm_limit, CFG_LAG, enq_grp_s2[GIDX_W*lane+:GIDX_W]
      );
      limit_qr[CNT_W*lane+:CNT_W] = limit_at(
          past_que_reserve, CFG_LAG, enq_que_s2[QIDX_W*lane+:QIDX_W]
      );
      count_gr[VAL_W*lane+:VAL_W] = wide(
          count_at(acct_g_res_use, enq_grp_s2[GIDX_W*lane+:GIDX_W])
      ) + change(
          grp_hits(enq_grp_s2[GIDX_W*lane+:GIDX_W]), slot_gr
      );
      count_gh[VAL_W*lane+:VAL_W] = wide(
          count_at(acct_g_hr_use, enq_grp_s2[GIDX_W*lane+:GIDX_W])
      ) + change(
          grp_hits(enq_grp_s2[GIDX_W*lane+:GIDX_W]), slot_gh
      );
      count_qr[VAL_W*lane+:VAL_W] = wide(
          count_at(acct_q_res_use, enq_que_s2[QIDX_W*lane+:QIDX_W])
      ) + change(
          que_hits(enq_que_s2[QIDX_W*lane+:QIDX_W]), slot_qr
      );
    end
  end


  // helper invariants, each S1 and S2 register against the counters and the limits its batch read
  wire [1:0] enq_valid_s1 = u_commit.u_adm.u_operands.enq_valid_s1;
  wire [2*GIDX_W-1:0] enq_grp_s1 = u_commit.u_adm.u_operands.enq_grp_s1;
  wire [2*QIDX_W-1:0] enq_que_s1 = u_commit.u_adm.u_operands.enq_que_s1;
  wire [2*CNT_W-1:0] res_g_s1 = u_commit.u_adm.u_operands.enq_res_g_s1;
  wire [2*CNT_W-1:0] hdrm_limit_s1 = u_commit.u_adm.u_operands.enq_hdrm_limit_s1;
  wire [2*CNT_W-1:0] res_q_s1 = u_commit.u_adm.u_operands.enq_res_q_s1;
  wire [2*CNT_W-1:0] fetch_gr_s1 = u_commit.u_acct.enq_gr_s1;
  wire [2*CNT_W-1:0] fetch_gh_s1 = u_commit.u_acct.enq_gh_s1;
  wire [2*CNT_W-1:0] fetch_qr_s1 = u_commit.u_acct.enq_qr_s1;
  wire [ROOM_W-1:0] pool_us_room_s1 = u_commit.u_adm.u_operands.pool_us_room_s1;
  wire [ROOM_W-1:0] pool_uh_room_s1 = u_commit.u_adm.u_operands.pool_uh_room_s1;
  wire [1:0] enq_valid_s2 = u_commit.u_adm.u_operands.enq_valid_s2;
  wire [2*ROOM_W-1:0] room_gr_s2 = u_commit.u_adm.u_enq.enq_room_gr_s2;
  wire [2*ROOM_W-1:0] room_gh_s2 = u_commit.u_adm.u_enq.enq_room_gh_s2;
  wire [2*ROOM_W-1:0] room_qr_s2 = u_commit.u_adm.u_enq.enq_room_qr_s2;
  wire [ROOM_W-1:0] pool_room_us_s2 = u_commit.u_adm.u_enq.pool_room_us_s2;
  wire [ROOM_W-1:0] pool_room_uh_s2 = u_commit.u_adm.u_enq.pool_room_uh_s2;
  wire [7:0] grp_match_s2 = u_commit.u_adm.u_enq.enq_grp_match_s2;
  wire [7:0] que_match_s2 = u_commit.u_adm.u_enq.enq_que_match_s2;

  function automatic [ROOM_W-1:0] room;
    input [CNT_W-1:0] limit;
    input [VAL_W-1:0] count;
    begin
      room = ROOM_W'(wide(limit) - count);
    end
  endfunction

  // the S1 window, -128 to 256
  function automatic [ROOM_W-1:0] window;
    input [CNT_W-1:0] limit;
    input [VAL_W-1:0] count;
    reg signed [VAL_W-1:0] value;
    begin
      value = $signed(wide(limit) - count);
      window = (value < -128) ? -13'sd128 : (value > 256) ? 13'sd256 : value[ROOM_W-1:0];
    end
  endfunction

  // each pool is its carried use, wrapped to the counter width
  wire pools_carried = acct_in_sh_use == carried_us[CNT_W-1:0] &&
      acct_hr_use == carried_uh[CNT_W-1:0];

  reg stage1_consistent;
  reg stage2_consistent;

  always @(*) begin
    stage1_consistent = enq_valid_s1 == 2'b00 || (
        pool_us_room_s1 == room(past_shared_size[0+:CNT_W], wide(acct_in_sh_use)) &&
        pool_uh_room_s1 == room(past_hdrm_size[0+:CNT_W], wide(acct_hr_use)));
    stage2_consistent = enq_valid_s2 == 2'b00 || (
        pool_room_us_s2 == window(past_shared_size[CNT_W+:CNT_W], carried_us) &&
        pool_room_uh_s2 == window(past_hdrm_size[CNT_W+:CNT_W], carried_uh));
    if (enq_valid_s2 == 2'b11) begin
      stage2_consistent = stage2_consistent &&
          u_commit.u_adm.u_enq.enq_same_grp_s2 == (enq_grp_s2[0+:GIDX_W] == enq_grp_s2[GIDX_W+:GIDX_W]) &&
          u_commit.u_adm.u_enq.enq_same_que_s2 == (enq_que_s2[0+:QIDX_W] == enq_que_s2[QIDX_W+:QIDX_W]);
    end
    for (int lane = 0; lane < 2; lane++) begin
      if (enq_valid_s1[lane]) begin
        stage1_consistent = stage1_consistent &&
            res_g_s1[CNT_W*lane+:CNT_W] == limit_at(
            past_grp_reserve, 1, enq_grp_s1[GIDX_W*lane+:GIDX_W]
        ) && hdrm_limit_s1[CNT_W*lane+:CNT_W] == limit_at(
            past_grp_hdrm_limit, 1, enq_grp_s1[GIDX_W*lane+:GIDX_W]
        ) && res_q_s1[CNT_W*lane+:CNT_W] == limit_at(
            past_que_reserve, 1, enq_que_s1[QIDX_W*lane+:QIDX_W]
        ) && fetch_gr_s1[CNT_W*lane+:CNT_W] == count_at(
            acct_g_res_use, enq_grp_s1[GIDX_W*lane+:GIDX_W]
        ) && fetch_gh_s1[CNT_W*lane+:CNT_W] == count_at(
            acct_g_hr_use, enq_grp_s1[GIDX_W*lane+:GIDX_W]
        ) && fetch_qr_s1[CNT_W*lane+:CNT_W] == count_at(
            acct_q_res_use, enq_que_s1[QIDX_W*lane+:QIDX_W]
        );
      end
      if (enq_valid_s2[lane]) begin
        stage2_consistent = stage2_consistent &&
            room_gr_s2[ROOM_W*lane+:ROOM_W] == room(limit_at(
            past_grp_reserve, 2, enq_grp_s2[GIDX_W*lane+:GIDX_W]
        ), wide(
            count_at(acct_g_res_use, enq_grp_s2[GIDX_W*lane+:GIDX_W])
        )) && room_gh_s2[ROOM_W*lane+:ROOM_W] == room(limit_at(
            past_grp_hdrm_limit, 2, enq_grp_s2[GIDX_W*lane+:GIDX_W]
        ), wide(
            count_at(acct_g_hr_use, enq_grp_s2[GIDX_W*lane+:GIDX_W])
        )) && room_qr_s2[ROOM_W*lane+:ROOM_W] == room(limit_at(
            past_que_reserve, 2, enq_que_s2[QIDX_W*lane+:QIDX_W]
        ), wide(
            count_at(acct_q_res_use, enq_que_s2[QIDX_W*lane+:QIDX_W])
        ));
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          stage2_consistent = stage2_consistent && (!slot_eff[slot] ||
              (grp_match_s2[4*lane+slot] ==
              (enq_grp_s2[GIDX_W*lane+:GIDX_W] == slot_grp[GIDX_W*slot+:GIDX_W]) &&
              que_match_s2[4*lane+slot] ==
              (enq_que_s2[QIDX_W*lane+:QIDX_W] == slot_que[QIDX_W*slot+:QIDX_W])));
        end
      end
    end
  end

  // The helpers are proven by induction in their own task and assumed in the tasks that
  // check the contract, which then need no state.
`ifdef ROOMS_CONTRACT
  bv_adm_rooms_contract #(
      .ROOM_W(ROOM_W),
      .ASSUME(0),
      .TERM  (`ROOMS_CONTRACT)
  ) u_rooms (
      .enq_live_s2     (enq_live_s2),
      .enq_grp_s2      (enq_grp_s2),
      .enq_que_s2      (enq_que_s2),
      .enq_room_gr_s2  (u_commit.u_adm.u_enq.enq_room_gr_s2),
      .enq_room_gs_s2  (u_commit.u_adm.u_enq.enq_room_gs_s2),
      .enq_room_gh_s2  (u_commit.u_adm.u_enq.enq_room_gh_s2),
      .enq_room_qr_s2  (u_commit.u_adm.u_enq.enq_room_qr_s2),
      .enq_room_qs_s2  (u_commit.u_adm.u_enq.enq_room_qs_s2),
      .pool_room_us_s2 (u_commit.u_adm.u_enq.pool_room_us_s2),
      .pool_room_uh_s2 (u_commit.u_adm.u_enq.pool_room_uh_s2),
      .enq_grp_match_s2(u_commit.u_adm.u_enq.enq_grp_match_s2),
      .enq_que_match_s2(u_commit.u_adm.u_enq.enq_que_match_s2),
      .enq_same_grp_s2 (u_commit.u_adm.u_enq.enq_same_grp_s2),
      .enq_same_que_s2 (u_commit.u_adm.u_enq.enq_same_que_s2),
      .prev_enq_eff    (u_commit.u_adm.u_enq.prev_enq_eff),
      .prev_enq_gr     (u_commit.u_adm.u_enq.prev_enq_gr),
      .prev_enq_gs     (u_commit.u_adm.u_enq.prev_enq_gs),
      .prev_enq_gh     (u_commit.u_adm.u_enq.prev_enq_gh),
      .prev_enq_qr     (u_commit.u_adm.u_enq.prev_enq_qr),
      .prev_enq_qs     (u_commit.u_adm.u_enq.prev_enq_qs),
      .prev_rel_eff    (u_commit.u_adm.u_enq.prev_rel_eff),
      .prev_rel_gr     (u_commit.u_adm.u_enq.prev_rel_gr),
      .prev_rel_gs     (u_commit.u_adm.u_enq.prev_rel_gs),
      .prev_rel_gh     (u_commit.u_adm.u_enq.prev_rel_gh),
      .prev_rel_qr     (u_commit.u_adm.u_enq.prev_rel_qr),
      .prev_rel_qs     (u_commit.u_adm.u_enq.prev_rel_qs),
      .limit_gr        (limit_gr),
      .limit_gh        (limit_gh),
      .limit_qr        (limit_qr),
      .limit_us        (past_shared_size[CNT_W*(CFG_LAG-1)+:CNT_W]),
      .limit_uh        (past_hdrm_size[CNT_W*(CFG_LAG-1)+:CNT_W]),
      .count_gr        (count_gr),
      .count_gh        (count_gh),
      .count_qr        (count_qr),
      .count_us        (carried_us + change_us),
      .count_uh        (carried_uh + change_uh)
  );

  always @(*) begin
    if (rst_n) begin
      assume (pools_carried);
      assume (stage1_consistent);
      assume (stage2_consistent);
    end
  end
`else
  always @(*) begin
    if (rst_n) begin
      assert (pools_carried);
      assert (stage1_consistent);
      assert (stage2_consistent);
    end
  end
`endif

endmodule
