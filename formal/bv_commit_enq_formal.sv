module bv_commit_enq_formal (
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
  localparam PART_W = 7;
  localparam VAL_W = 16;

  // property checked by this task
  parameter CHECK = 0;
  localparam C_WINDOW = 0;
  localparam C_SPLIT = 1;
  localparam C_CHARGE = 2;
  localparam C_CARRIED = 3;

  // counter kind checked by the charge task, {UH, US} together, then GR, GH and QR, or all
  parameter KIND = -1;

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_widths.vh"
  /* verilator lint_on UNUSEDPARAM */

  // a batch in S3 read its configuration this many cycles ago, one in S2 one cycle less
  localparam CFG_LAG = 3;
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
  wire [NUM_GROUPS*CNT_W-1:0] acct_g_sh_use;
  wire [NUM_GROUPS*CNT_W-1:0] acct_g_hr_use;
  wire [NUM_QUEUES*CNT_W-1:0] acct_q_res_use;
  wire [NUM_QUEUES*CNT_W-1:0] acct_q_sh_use;
  wire [NUM_PORTS*CNT_W-1:0] acct_in_total;
  wire [NUM_PORTS*CNT_W-1:0] acct_out_total;
  wire [CNT_W-1:0] acct_in_sh_use;
  wire [CNT_W-1:0] acct_out_sh_use;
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
      .acct_g_sh_use       (acct_g_sh_use),
      .acct_g_hr_use       (acct_g_hr_use),
      .acct_q_res_use      (acct_q_res_use),
      .acct_q_sh_use       (acct_q_sh_use),
      .acct_in_total       (acct_in_total),
      .acct_out_total      (acct_out_total),
      .acct_in_sh_use      (acct_in_sh_use),
      .acct_out_sh_use     (acct_out_sh_use),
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

  // operands and outputs of bv_adm_enq, whose outputs are cut
  wire [2*LEN_W-1:0] enq_len_s2 = u_commit.u_adm.u_enq.enq_len_s2;
  wire [PART_W-1:0] enq_len_pair_s2 = u_commit.u_adm.u_enq.enq_len_pair_s2;
  wire [1:0] enq_live_s2 = u_commit.u_adm.u_enq.enq_live_s2;
  wire [1:0] enq_lossless_s2 = u_commit.u_adm.u_enq.enq_lossless_s2;
  wire [2*ROOM_W-1:0] enq_room_gr_s2 = u_commit.u_adm.u_enq.enq_room_gr_s2;
  wire [2*ROOM_W-1:0] enq_room_gs_s2 = u_commit.u_adm.u_enq.enq_room_gs_s2;
  wire [2*ROOM_W-1:0] enq_room_gh_s2 = u_commit.u_adm.u_enq.enq_room_gh_s2;
  wire [2*ROOM_W-1:0] enq_room_qr_s2 = u_commit.u_adm.u_enq.enq_room_qr_s2;
  wire [2*ROOM_W-1:0] enq_room_qs_s2 = u_commit.u_adm.u_enq.enq_room_qs_s2;
  wire [ROOM_W-1:0] pool_room_us_s2 = u_commit.u_adm.u_enq.pool_room_us_s2;
  wire [ROOM_W-1:0] pool_room_uh_s2 = u_commit.u_adm.u_enq.pool_room_uh_s2;
  wire [7:0] enq_grp_match_s2 = u_commit.u_adm.u_enq.enq_grp_match_s2;
  wire [7:0] enq_que_match_s2 = u_commit.u_adm.u_enq.enq_que_match_s2;
  wire enq_same_grp_s2 = u_commit.u_adm.u_enq.enq_same_grp_s2;
  wire enq_same_que_s2 = u_commit.u_adm.u_enq.enq_same_que_s2;
  wire [1:0] prev_enq_eff = u_commit.u_adm.u_enq.prev_enq_eff;
  wire [2*LEN_W-1:0] prev_enq_gr = u_commit.u_adm.u_enq.prev_enq_gr;
  wire [2*LEN_W-1:0] prev_enq_gs = u_commit.u_adm.u_enq.prev_enq_gs;
  wire [2*LEN_W-1:0] prev_enq_gh = u_commit.u_adm.u_enq.prev_enq_gh;
  wire [2*LEN_W-1:0] prev_enq_qr = u_commit.u_adm.u_enq.prev_enq_qr;
  wire [2*LEN_W-1:0] prev_enq_qs = u_commit.u_adm.u_enq.prev_enq_qs;
  wire [1:0] prev_rel_eff = u_commit.u_adm.u_enq.prev_rel_eff;
  wire [2*LEN_W-1:0] prev_rel_gr = u_commit.u_adm.u_enq.prev_rel_gr;
  wire [2*LEN_W-1:0] prev_rel_gs = u_commit.u_adm.u_enq.prev_rel_gs;
  wire [2*LEN_W-1:0] prev_rel_gh = u_commit.u_adm.u_enq.prev_rel_gh;
  wire [2*LEN_W-1:0] prev_rel_qr = u_commit.u_adm.u_enq.prev_rel_qr;
  wire [2*LEN_W-1:0] prev_rel_qs = u_commit.u_adm.u_enq.prev_rel_qs;
  wire [1:0] enq_admit_s2 = u_commit.u_adm.u_enq.enq_admit_s2;
  wire [2*REASON_W-1:0] enq_reason_s2 = u_commit.u_adm.u_enq.enq_reason_s2;
  wire [2*LEN_W-1:0] enq_gr_s2 = u_commit.u_adm.u_enq.enq_gr_s2;
  wire [2*LEN_W-1:0] enq_gs_s2 = u_commit.u_adm.u_enq.enq_gs_s2;
  wire [2*LEN_W-1:0] enq_gh_s2 = u_commit.u_adm.u_enq.enq_gh_s2;
  wire [2*LEN_W-1:0] enq_qr_s2 = u_commit.u_adm.u_enq.enq_qr_s2;
  wire [2*LEN_W-1:0] enq_qs_s2 = u_commit.u_adm.u_enq.enq_qs_s2;

  // operand window of bv_adm_enq
  wire in_window;

  bv_adm_enq_window #(
      .ROOM_W(ROOM_W),
      .PART_W(PART_W)
  ) u_window (
      .enq_len_s2     (enq_len_s2),
      .enq_len_pair_s2(enq_len_pair_s2),
      .enq_live_s2    (enq_live_s2),
      .enq_lossless_s2(enq_lossless_s2),
      .enq_room_gr_s2 (enq_room_gr_s2),
      .enq_room_gs_s2 (enq_room_gs_s2),
      .enq_room_gh_s2 (enq_room_gh_s2),
      .enq_room_qr_s2 (enq_room_qr_s2),
      .enq_room_qs_s2 (enq_room_qs_s2),
      .pool_room_us_s2(pool_room_us_s2),
      .pool_room_uh_s2(pool_room_uh_s2),
      .enq_same_grp_s2(enq_same_grp_s2),
      .in_window      (in_window)
  );

  // S1 registers of a request, loaded together with its valid
  wire [1:0] valid_s1 = u_commit.u_adm.u_operands.enq_valid_s1;
  wire [1:0] malformed_s1 = u_commit.u_adm.u_operands.enq_malformed_s1;
  wire [2*LEN_W-1:0] len_s1 = u_commit.u_adm.u_operands.enq_len_s1;
  wire [2*GIDX_W-1:0] grp_s1 = u_commit.u_adm.u_operands.enq_grp_s1;
  wire [1:0] lossless_s1 = u_commit.u_adm.u_operands.enq_lossless_s1;

  reg stage1_consistent;

  always @(*) begin
    stage1_consistent = valid_s1 != 2'b11 || grp_s1[0+:GIDX_W] != grp_s1[GIDX_W+:GIDX_W] ||
        lossless_s1[0] == lossless_s1[1];
    for (int lane = 0; lane < 2; lane++) begin
      stage1_consistent = stage1_consistent && (!valid_s1[lane] || malformed_s1[lane] ||
          len_s1[LEN_W*lane+:LEN_W] != 0);
    end
  end

  // split half of the enqueue guarantee, in the form bv_commit_formal assumes
  reg enq_split_kept;

  always @(*) begin
    enq_split_kept = 1'b1;
    for (int lane = 0; lane < 2; lane++) begin
      enq_split_kept = enq_split_kept && (!enq_admit_s2[lane] || (enq_live_s2[lane] &&
          enq_reason_s2[REASON_W*lane+:REASON_W] == RSN_ADMIT &&
          {2'b00, enq_gr_s2[LEN_W*lane+:LEN_W]} + {2'b00, enq_gs_s2[LEN_W*lane+:LEN_W]} +
          {2'b00, enq_gh_s2[LEN_W*lane+:LEN_W]} == {2'b00, enq_len_s2[LEN_W*lane+:LEN_W]} &&
          {2'b00, enq_qr_s2[LEN_W*lane+:LEN_W]} + {2'b00, enq_qs_s2[LEN_W*lane+:LEN_W]} ==
          {2'b00, enq_len_s2[LEN_W*lane+:LEN_W]}));
    end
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

  // the same limits one to three cycles ago, for the batches in S1, S2 and S3
  reg [CFG_LAG*CNT_W-1:0] past_shared_size;
  reg [CFG_LAG*CNT_W-1:0] past_hdrm_size;
  reg [CFG_LAG*NUM_GROUPS*CNT_W-1:0] past_grp_reserve;
  reg [CFG_LAG*NUM_GROUPS*CNT_W-1:0] past_grp_hdrm_limit;
  reg [CFG_LAG*NUM_QUEUES*CNT_W-1:0] past_que_reserve;

  always @(posedge clk) begin
    past_shared_size <= {past_shared_size[0+:(CFG_LAG-1)*CNT_W], cfg_shared_size};
    past_hdrm_size <= {past_hdrm_size[0+:(CFG_LAG-1)*CNT_W], cfg_hdrm_size};
    past_grp_reserve <= {past_grp_reserve[0+:(CFG_LAG-1)*NUM_GROUPS*CNT_W], grp_reserve};
    past_grp_hdrm_limit <= {past_grp_hdrm_limit[0+:(CFG_LAG-1)*NUM_GROUPS*CNT_W], grp_hdrm_limit};
    past_que_reserve <= {past_que_reserve[0+:(CFG_LAG-1)*NUM_QUEUES*CNT_W], que_reserve};
  end

  function automatic [CNT_W-1:0] size_at;
    input [CFG_LAG*CNT_W-1:0] past;
    input integer age;
    begin
      size_at = past[CNT_W*(age-1)+:CNT_W];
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

  function automatic [CNT_W-1:0] count_at;
    input [NUM_GROUPS*CNT_W-1:0] bus;
    input [GIDX_W-1:0] index;
    begin
      count_at = bus[CNT_W*index+:CNT_W];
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

  // pool use a batch in S2 meets in S3, kept as in bv_adm_rooms_formal
  wire [VAL_W-1:0] change_us = change(slot_eff, slot_gs);
  wire [VAL_W-1:0] change_uh = change(slot_eff, slot_gh);
  reg  [VAL_W-1:0] carried_us;
  reg  [VAL_W-1:0] carried_uh;

  always @(posedge clk) begin
    carried_us <= rst_n ? wide(acct_in_sh_use) + change_us : {VAL_W{1'b0}};
    carried_uh <= rst_n ? wide(acct_hr_use) + change_uh : {VAL_W{1'b0}};
  end

  wire [2*GIDX_W-1:0] enq_grp_s2 = u_commit.u_adm.u_operands.enq_grp_s2;
  wire [2*QIDX_W-1:0] enq_que_s2 = u_commit.u_adm.u_operands.enq_que_s2;

  // limits the batch in S2 read at S0 and counts it meets in S3, per lane
  reg [2*CNT_W-1:0] limit_gr;
  reg [2*CNT_W-1:0] limit_gh;
  reg [2*CNT_W-1:0] limit_qr;
  reg [2*VAL_W-1:0] count_gr;
  reg [2*VAL_W-1:0] count_gh;
  reg [2*VAL_W-1:0] count_qr;

  always @(*) begin
    for (int lane = 0; lane < 2; lane++) begin
      limit_gr[CNT_W*lane+:CNT_W] = limit_at(
          past_grp_reserve, CFG_LAG - 1, enq_grp_s2[GIDX_W*lane+:GIDX_W]
      );
      limit_gh[CNT_W*lane+:CNT_W] = limit_at(
          past_grp_hdrm_limit, CFG_LAG - 1, enq_grp_s2[GIDX_W*lane+:GIDX_W]
      );
      limit_qr[CNT_W*lane+:CNT_W] = limit_at(
          past_que_reserve, CFG_LAG - 1, enq_que_s2[QIDX_W*lane+:QIDX_W]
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

  // no counter wraps under the batch in S3, proven of the counter bank and taken here one
  // cycle late, so that the guarantee of a batch rests only on the batches ahead of it
  wire unused_split;
  wire unused_covered;
  wire next_within;

  bv_acct_update_contract #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PRIOS(NUM_PRIOS),
      .NUM_CELLS(NUM_CELLS)
  ) u_update_contract (
      .adm_enq_eff_s3     (u_commit.adm_enq_eff_s3),
      .adm_enq_grp_s3     (u_commit.adm_enq_grp_s3),
      .adm_enq_que_s3     (u_commit.adm_enq_que_s3),
      .adm_enq_in_port_s3 (u_commit.adm_enq_in_port_s3),
      .adm_enq_out_port_s3(u_commit.adm_enq_out_port_s3),
      .adm_enq_len_s3     (u_commit.adm_enq_len_s3),
      .adm_enq_gr_s3      (u_commit.adm_enq_gr_s3),
      .adm_enq_gs_s3      (u_commit.adm_enq_gs_s3),
      .adm_enq_gh_s3      (u_commit.adm_enq_gh_s3),
      .adm_enq_qr_s3      (u_commit.adm_enq_qr_s3),
      .adm_enq_qs_s3      (u_commit.adm_enq_qs_s3),
      .adm_rel_eff_s3     (u_commit.adm_rel_eff_s3),
      .adm_rel_grp_s3     (u_commit.adm_rel_grp_s3),
      .adm_rel_que_s3     (u_commit.adm_rel_que_s3),
      .adm_rel_in_port_s3 (u_commit.adm_rel_in_port_s3),
      .adm_rel_out_port_s3(u_commit.adm_rel_out_port_s3),
      .adm_rel_len_s3     (u_commit.adm_rel_len_s3),
      .adm_rel_gr_s3      (u_commit.adm_rel_gr_s3),
      .adm_rel_gs_s3      (u_commit.adm_rel_gs_s3),
      .adm_rel_gh_s3      (u_commit.adm_rel_gh_s3),
      .adm_rel_qr_s3      (u_commit.adm_rel_qr_s3),
      .adm_rel_qs_s3      (u_commit.adm_rel_qs_s3),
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
      .batch_split        (unused_split),
      .returns_covered    (unused_covered),
      .next_within        (next_within)
  );

  reg within_before = 1'b1;

  always @(posedge clk) begin
    within_before <= next_within;
  end

  // charge half of the enqueue guarantee, in the form bv_acct_update_formal assumes
  reg [NUM_GROUPS*CNT_W-1:0] lag_grp_reserve;
  reg [NUM_GROUPS*CNT_W-1:0] lag_grp_hdrm;
  reg [NUM_QUEUES*CNT_W-1:0] lag_que_reserve;

  always @(*) begin
    for (int grp = 0; grp < NUM_GROUPS; grp++) begin
      lag_grp_reserve[CNT_W*grp+:CNT_W] = limit_at(past_grp_reserve, CFG_LAG, grp);
      lag_grp_hdrm[CNT_W*grp+:CNT_W] = limit_at(past_grp_hdrm_limit, CFG_LAG, grp);
    end
    for (int que = 0; que < NUM_QUEUES; que++) begin
      lag_que_reserve[CNT_W*que+:CNT_W] = limit_at(past_que_reserve, CFG_LAG, que);
    end
  end

  wire [4:0] kind_fits;

  bv_commit_enq_charge #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PRIOS(NUM_PRIOS),
      .NUM_CELLS(NUM_CELLS)
  ) u_charge (
      .adm_enq_eff_s3   (u_commit.adm_enq_eff_s3),
      .adm_enq_grp_s3   (u_commit.adm_enq_grp_s3),
      .adm_enq_que_s3   (u_commit.adm_enq_que_s3),
      .adm_enq_gr_s3    (u_commit.adm_enq_gr_s3),
      .adm_enq_gs_s3    (u_commit.adm_enq_gs_s3),
      .adm_enq_gh_s3    (u_commit.adm_enq_gh_s3),
      .adm_enq_qr_s3    (u_commit.adm_enq_qr_s3),
      .acct_g_res_use   (acct_g_res_use),
      .acct_g_hr_use    (acct_g_hr_use),
      .acct_q_res_use   (acct_q_res_use),
      .acct_in_sh_use   (acct_in_sh_use),
      .acct_hr_use      (acct_hr_use),
      .limit_shared_size(size_at(past_shared_size, CFG_LAG)),
      .limit_hdrm_size  (size_at(past_hdrm_size, CFG_LAG)),
      .limit_grp_reserve(lag_grp_reserve),
      .limit_grp_hdrm   (lag_grp_hdrm),
      .limit_que_reserve(lag_que_reserve),
      .kind_fits        (kind_fits)
  );

  wire enq_charges_fit = &kind_fits;

  // the pools meet no wrap either, so their carried use is exact
  wire pools_exact = carried_us == wide(acct_in_sh_use) && carried_uh == wide(acct_hr_use);

  // proven contracts of bv_adm_enq, its operand rooms and the slot totals
  generate
    if (CHECK != C_WINDOW) begin : g_enq
      bv_adm_enq_contract #(
          .ROOM_W(ROOM_W),
          .PART_W(PART_W),
          .ASSUME(1)
      ) u_enq_contract (
          .enq_len_s2      (enq_len_s2),
          .enq_len_pair_s2 (enq_len_pair_s2),
          .enq_live_s2     (enq_live_s2),
          .enq_lossless_s2 (enq_lossless_s2),
          .enq_room_gr_s2  (enq_room_gr_s2),
          .enq_room_gs_s2  (enq_room_gs_s2),
          .enq_room_gh_s2  (enq_room_gh_s2),
          .enq_room_qr_s2  (enq_room_qr_s2),
          .enq_room_qs_s2  (enq_room_qs_s2),
          .pool_room_us_s2 (pool_room_us_s2),
          .pool_room_uh_s2 (pool_room_uh_s2),
          .enq_grp_match_s2(enq_grp_match_s2),
          .enq_que_match_s2(enq_que_match_s2),
          .enq_same_grp_s2 (enq_same_grp_s2),
          .enq_same_que_s2 (enq_same_que_s2),
          .prev_enq_eff    (prev_enq_eff),
          .prev_enq_gr     (prev_enq_gr),
          .prev_enq_gs     (prev_enq_gs),
          .prev_enq_gh     (prev_enq_gh),
          .prev_enq_qr     (prev_enq_qr),
          .prev_enq_qs     (prev_enq_qs),
          .prev_rel_eff    (prev_rel_eff),
          .prev_rel_gr     (prev_rel_gr),
          .prev_rel_gs     (prev_rel_gs),
          .prev_rel_gh     (prev_rel_gh),
          .prev_rel_qr     (prev_rel_qr),
          .prev_rel_qs     (prev_rel_qs),
          .enq_admit_s2    (enq_admit_s2),
          .enq_reason_s2   (enq_reason_s2),
          .enq_gr_s2       (enq_gr_s2),
          .enq_gs_s2       (enq_gs_s2),
          .enq_gh_s2       (enq_gh_s2),
          .enq_qr_s2       (enq_qr_s2),
          .enq_qs_s2       (enq_qs_s2)
      );
    end

    if (CHECK == C_CHARGE) begin : g_charge
      bv_adm_rooms_contract #(
          .ROOM_W(ROOM_W),
          .ASSUME(1)
      ) u_rooms_contract (
          .enq_live_s2     (enq_live_s2),
          .enq_grp_s2      (enq_grp_s2),
          .enq_que_s2      (enq_que_s2),
          .enq_room_gr_s2  (enq_room_gr_s2),
          .enq_room_gs_s2  (enq_room_gs_s2),
          .enq_room_gh_s2  (enq_room_gh_s2),
          .enq_room_qr_s2  (enq_room_qr_s2),
          .enq_room_qs_s2  (enq_room_qs_s2),
          .pool_room_us_s2 (pool_room_us_s2),
          .pool_room_uh_s2 (pool_room_uh_s2),
          .enq_grp_match_s2(enq_grp_match_s2),
          .enq_que_match_s2(enq_que_match_s2),
          .enq_same_grp_s2 (enq_same_grp_s2),
          .enq_same_que_s2 (enq_same_que_s2),
          .prev_enq_eff    (prev_enq_eff),
          .prev_enq_gr     (prev_enq_gr),
          .prev_enq_gs     (prev_enq_gs),
          .prev_enq_gh     (prev_enq_gh),
          .prev_enq_qr     (prev_enq_qr),
          .prev_enq_qs     (prev_enq_qs),
          .prev_rel_eff    (prev_rel_eff),
          .prev_rel_gr     (prev_rel_gr),
          .prev_rel_gs     (prev_rel_gs),
          .prev_rel_gh     (prev_rel_gh),
          .prev_rel_qr     (prev_rel_qr),
          .prev_rel_qs     (prev_rel_qs),
          .limit_gr        (limit_gr),
          .limit_gh        (limit_gh),
          .limit_qr        (limit_qr),
          .limit_us        (size_at(past_shared_size, CFG_LAG - 1)),
          .limit_uh        (size_at(past_hdrm_size, CFG_LAG - 1)),
          .count_gr        (count_gr),
          .count_gh        (count_gh),
          .count_qr        (count_qr),
          .count_us        (carried_us + change_us),
          .count_uh        (carried_uh + change_uh)
      );

      bv_acct_slot_contract #(
          .NUM_PORTS(NUM_PORTS),
          .NUM_PRIOS(NUM_PRIOS),
          .NUM_CELLS(NUM_CELLS),
          .ASSUME   (1)
      ) u_slot_contract (
          .adm_enq_eff_s3     (u_commit.adm_enq_eff_s3),
          .adm_enq_grp_s3     (u_commit.adm_enq_grp_s3),
          .adm_enq_que_s3     (u_commit.adm_enq_que_s3),
          .adm_enq_in_port_s3 (u_commit.adm_enq_in_port_s3),
          .adm_enq_out_port_s3(u_commit.adm_enq_out_port_s3),
          .adm_enq_len_s3     (u_commit.adm_enq_len_s3),
          .adm_enq_gr_s3      (u_commit.adm_enq_gr_s3),
          .adm_enq_gs_s3      (u_commit.adm_enq_gs_s3),
          .adm_enq_gh_s3      (u_commit.adm_enq_gh_s3),
          .adm_enq_qr_s3      (u_commit.adm_enq_qr_s3),
          .adm_enq_qs_s3      (u_commit.adm_enq_qs_s3),
          .adm_rel_eff_s3     (u_commit.adm_rel_eff_s3),
          .adm_rel_grp_s3     (u_commit.adm_rel_grp_s3),
          .adm_rel_que_s3     (u_commit.adm_rel_que_s3),
          .adm_rel_in_port_s3 (u_commit.adm_rel_in_port_s3),
          .adm_rel_out_port_s3(u_commit.adm_rel_out_port_s3),
          .adm_rel_len_s3     (u_commit.adm_rel_len_s3),
          .adm_rel_gr_s3      (u_commit.adm_rel_gr_s3),
          .adm_rel_gs_s3      (u_commit.adm_rel_gs_s3),
          .adm_rel_gh_s3      (u_commit.adm_rel_gh_s3),
          .adm_rel_qr_s3      (u_commit.adm_rel_qr_s3),
          .adm_rel_qs_s3      (u_commit.adm_rel_qs_s3),
          .gr_total           (u_commit.u_acct.gr_total),
          .gs_total           (u_commit.u_acct.gs_total),
          .gh_total           (u_commit.u_acct.gh_total),
          .qr_total           (u_commit.u_acct.qr_total),
          .qs_total           (u_commit.u_acct.qs_total),
          .in_total           (u_commit.u_acct.in_total),
          .out_total          (u_commit.u_acct.out_total)
      );
    end
  endgenerate

  // The window is proven here of bv_commit and assumed by the other tasks. The charge half
  // of a batch in S3 is shown from its decision and rooms in S2, one cycle before, and the
  // absence of wraps in the cycles before its own.
  always @(*) begin
    if (CHECK == C_WINDOW) begin
      if (started && rst_n) begin
        assert (stage1_consistent);
        assert (in_window);
      end
    end else begin
      if (started && rst_n) begin
        assume (in_window);
      end
      if (CHECK == C_SPLIT) begin
        assert (enq_split_kept);
      end
      if (CHECK == C_CARRIED) begin
        assume (within_before);
        if (rst_n) begin
          assert (pools_exact);
        end
      end
      if (CHECK == C_CHARGE) begin
        assume (within_before);
        if (rst_n) begin
          assume (pools_exact);
        end
        if (started && rst_n) begin
          if (KIND < 0) begin
            assert (enq_charges_fit);
          end else if (KIND == 0) begin
            assert (kind_fits[1:0] == 2'b11);
          end else begin
            assert (kind_fits[KIND+1]);
          end
        end
      end
    end
  end

endmodule
