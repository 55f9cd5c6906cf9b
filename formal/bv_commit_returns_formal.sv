module bv_commit_returns_formal (
    clk,
    rst_n
);

  localparam NUM_PORTS = 2;
  localparam NUM_PRIOS = 2;
  localparam NUM_CELLS = 32;
  localparam ROOM_W = 13;
  localparam PART_W = 7;

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_widths.vh"
  /* verilator lint_on UNUSEDPARAM */

  // property checked by this task
  parameter CHECK = 0;
  localparam C_HELPERS = 0;
  localparam C_FORWARD = 1;
  localparam C_BOUNDS = 2;
  localparam C_WINDOW = 3;
  localparam C_LANE = 4;
  localparam C_NEXT = 5;
  localparam C_RETURNS = 6;
  localparam C_TOTALS = 7;
  localparam C_PARTS = 8;

  // the lane and counter kind of a C_LANE task, and the slot step of a C_PARTS task in KIND
  parameter LANE = 0;
  parameter KIND = 0;
  localparam NUM_KINDS = 5;
  localparam KIND_GR = 0;
  localparam KIND_GS = 1;
  localparam KIND_GH = 2;
  localparam KIND_QR = 3;
  localparam KIND_QS = 4;

  localparam NUM_SLOTS = 4;
  localparam VAL_W = 16;

  input wire clk;
  input wire rst_n;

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

  // requests, configuration and the other outputs are left open and driven freely
  bv_commit #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PRIOS(NUM_PRIOS),
      .NUM_CELLS(NUM_CELLS)
  ) u_commit (
      .clk            (clk),
      .rst_n          (rst_n),
      .acct_g_res_use (acct_g_res_use),
      .acct_g_sh_use  (acct_g_sh_use),
      .acct_g_hr_use  (acct_g_hr_use),
      .acct_q_res_use (acct_q_res_use),
      .acct_q_sh_use  (acct_q_sh_use),
      .acct_in_total  (acct_in_total),
      .acct_out_total (acct_out_total),
      .acct_in_sh_use (acct_in_sh_use),
      .acct_out_sh_use(acct_out_sh_use),
      .acct_hr_use    (acct_hr_use)
  );

  // reset in the first cycle only
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    assume (rst_n == started);
  end

  // batch in S3, the one the counters take at the next edge
  wire [1:0] enq_eff = u_commit.adm_enq_eff_s3;
  wire [2*GIDX_W-1:0] enq_grp = u_commit.adm_enq_grp_s3;
  wire [2*QIDX_W-1:0] enq_que = u_commit.adm_enq_que_s3;
  wire [1:0] rel_eff = u_commit.adm_rel_eff_s3;
  wire [2*GIDX_W-1:0] rel_grp = u_commit.adm_rel_grp_s3;
  wire [2*QIDX_W-1:0] rel_que = u_commit.adm_rel_que_s3;
  wire [NUM_SLOTS-1:0] prev_eff = {rel_eff, enq_eff};
  wire [NUM_SLOTS*GIDX_W-1:0] prev_grp = {rel_grp, enq_grp};
  wire [NUM_SLOTS*QIDX_W-1:0] prev_que = {rel_que, enq_que};
  wire [NUM_SLOTS*LEN_W-1:0] prev_len = {u_commit.adm_rel_len_s3, u_commit.adm_enq_len_s3};
  wire [NUM_SLOTS*LEN_W-1:0] prev_gr = {u_commit.adm_rel_gr_s3, u_commit.adm_enq_gr_s3};
  wire [NUM_SLOTS*LEN_W-1:0] prev_gs = {u_commit.adm_rel_gs_s3, u_commit.adm_enq_gs_s3};
  wire [NUM_SLOTS*LEN_W-1:0] prev_gh = {u_commit.adm_rel_gh_s3, u_commit.adm_enq_gh_s3};
  wire [NUM_SLOTS*LEN_W-1:0] prev_qr = {u_commit.adm_rel_qr_s3, u_commit.adm_enq_qr_s3};
  wire [NUM_SLOTS*LEN_W-1:0] prev_qs = {u_commit.adm_rel_qs_s3, u_commit.adm_enq_qs_s3};

  function automatic [CNT_W-1:0] count_at;
    input [NUM_GROUPS*CNT_W-1:0] bus;
    input [GIDX_W-1:0] index;
    begin
      count_at = bus[CNT_W*index+:CNT_W];
    end
  endfunction

  function automatic [ROOM_W-1:0] room_of;
    input [CNT_W-1:0] value;
    begin
      room_of = {{(ROOM_W - CNT_W) {1'b0}}, value};
    end
  endfunction

  // a well-formed request names its port in the upper bits of its group and queue
  function automatic well_formed;
    input malformed;
    input [LEN_W-1:0] len;
    input [GIDX_W-1:0] grp;
    input [QIDX_W-1:0] que;
    input [PIDX_W-1:0] in_pidx;
    input [PIDX_W-1:0] out_pidx;
    begin
      well_formed = malformed || (len != 0 && in_pidx == grp / NUM_PRIOS &&
          out_pidx == que / NUM_PRIOS);
    end
  endfunction

  // release lanes at S1 and S2
  wire [1:0] rel_valid_s1 = u_commit.u_adm.u_operands.rel_valid_s1;
  wire [1:0] rel_malformed_s1 = u_commit.u_adm.u_operands.rel_malformed_s1;
  wire [2*LEN_W-1:0] rel_len_s1 = u_commit.u_adm.u_operands.rel_len_s1;
  wire [2*GIDX_W-1:0] rel_grp_s1 = u_commit.u_adm.u_operands.rel_grp_s1;
  wire [2*QIDX_W-1:0] rel_que_s1 = u_commit.u_adm.u_operands.rel_que_s1;
  wire [2*PIDX_W-1:0] rel_in_pidx_s1 = u_commit.u_adm.u_operands.rel_in_pidx_s1;
  wire [2*PIDX_W-1:0] rel_out_pidx_s1 = u_commit.u_adm.u_operands.rel_out_pidx_s1;
  wire [2*CNT_W-1:0] fetch_gr_s1 = u_commit.u_acct.rel_gr_s1;
  wire [2*CNT_W-1:0] fetch_gs_s1 = u_commit.u_acct.rel_gs_s1;
  wire [2*CNT_W-1:0] fetch_gh_s1 = u_commit.u_acct.rel_gh_s1;
  wire [2*CNT_W-1:0] fetch_qr_s1 = u_commit.u_acct.rel_qr_s1;
  wire [2*CNT_W-1:0] fetch_qs_s1 = u_commit.u_acct.rel_qs_s1;

  wire [1:0] rel_valid_s2 = u_commit.u_adm.u_operands.rel_valid_s2;
  wire [1:0] rel_malformed_s2 = u_commit.u_adm.u_operands.rel_malformed_s2;
  wire [2*LEN_W-1:0] rel_len_s2 = u_commit.u_adm.u_operands.rel_len_s2;
  wire [2*GIDX_W-1:0] rel_grp_s2 = u_commit.u_adm.u_operands.rel_grp_s2;
  wire [2*QIDX_W-1:0] rel_que_s2 = u_commit.u_adm.u_operands.rel_que_s2;
  wire [2*PIDX_W-1:0] rel_in_pidx_s2 = u_commit.u_adm.u_operands.rel_in_pidx_s2;
  wire [2*PIDX_W-1:0] rel_out_pidx_s2 = u_commit.u_adm.u_operands.rel_out_pidx_s2;
  wire [2*ROOM_W-1:0] rel_cnt_gt_s2 = u_commit.u_adm.u_operands.rel_cnt_gt_s2;
  wire [2*ROOM_W-1:0] rel_cnt_gh_s2 = u_commit.u_adm.u_operands.rel_cnt_gh_s2;
  wire [2*ROOM_W-1:0] rel_cnt_gs_s2 = u_commit.u_adm.u_operands.rel_cnt_gs_s2;
  wire [2*ROOM_W-1:0] rel_cnt_qt_s2 = u_commit.u_adm.u_operands.rel_cnt_qt_s2;
  wire [2*ROOM_W-1:0] rel_cnt_qs_s2 = u_commit.u_adm.u_operands.rel_cnt_qs_s2;
  wire [7:0] rel_grp_match_s2 = u_commit.u_adm.u_operands.rel_grp_match_s2;
  wire [7:0] rel_que_match_s2 = u_commit.u_adm.u_operands.rel_que_match_s2;
  wire rel_same_grp_s2 = u_commit.u_adm.u_operands.rel_same_grp_s2;
  wire rel_same_que_s2 = u_commit.u_adm.u_operands.rel_same_que_s2;
  wire [PART_W-1:0] rel_len_pair_s2 = u_commit.u_adm.u_operands.rel_len_pair_s2;

  // helper invariants, the counts of every valid release lane against the counters
  reg stage1_counts;
  reg stage2_counts;

  always @(*) begin
    stage1_counts = 1'b1;
    stage2_counts = 1'b1;
    for (int lane = 0; lane < 2; lane++) begin
      if (rel_valid_s1[lane]) begin
        stage1_counts = stage1_counts && well_formed(
          rel_malformed_s1[lane],
          rel_len_s1[LEN_W*lane+:LEN_W],
          rel_grp_s1[GIDX_W*lane+:GIDX_W],
          rel_que_s1[QIDX_W*lane+:QIDX_W],
          rel_in_pidx_s1[PIDX_W*lane+:PIDX_W],
          rel_out_pidx_s1[PIDX_W*lane+:PIDX_W]
        ) && fetch_gr_s1[CNT_W*lane+:CNT_W] == count_at(
          acct_g_res_use, rel_grp_s1[GIDX_W*lane+:GIDX_W]
        ) && fetch_gs_s1[CNT_W*lane+:CNT_W] == count_at(
          acct_g_sh_use, rel_grp_s1[GIDX_W*lane+:GIDX_W]
        ) && fetch_gh_s1[CNT_W*lane+:CNT_W] == count_at(
          acct_g_hr_use, rel_grp_s1[GIDX_W*lane+:GIDX_W]
        ) && fetch_qr_s1[CNT_W*lane+:CNT_W] == count_at(
          acct_q_res_use, rel_que_s1[QIDX_W*lane+:QIDX_W]
        ) && fetch_qs_s1[CNT_W*lane+:CNT_W] == count_at(
          acct_q_sh_use, rel_que_s1[QIDX_W*lane+:QIDX_W]
        );
      end

      if (rel_valid_s2[lane]) begin
        stage2_counts = stage2_counts && well_formed(
          rel_malformed_s2[lane],
          rel_len_s2[LEN_W*lane+:LEN_W],
          rel_grp_s2[GIDX_W*lane+:GIDX_W],
          rel_que_s2[QIDX_W*lane+:QIDX_W],
          rel_in_pidx_s2[PIDX_W*lane+:PIDX_W],
          rel_out_pidx_s2[PIDX_W*lane+:PIDX_W]
        ) && rel_cnt_gt_s2[ROOM_W*lane+:ROOM_W] == room_of(
          count_at(acct_g_res_use, rel_grp_s2[GIDX_W*lane+:GIDX_W])
        ) + room_of(
          count_at(acct_g_sh_use, rel_grp_s2[GIDX_W*lane+:GIDX_W])
        ) + room_of(
          count_at(acct_g_hr_use, rel_grp_s2[GIDX_W*lane+:GIDX_W])
        ) && rel_cnt_gh_s2[ROOM_W*lane+:ROOM_W] == room_of(
          count_at(acct_g_hr_use, rel_grp_s2[GIDX_W*lane+:GIDX_W])
        ) && rel_cnt_gs_s2[ROOM_W*lane+:ROOM_W] == room_of(
          count_at(acct_g_sh_use, rel_grp_s2[GIDX_W*lane+:GIDX_W])
        ) && rel_cnt_qt_s2[ROOM_W*lane+:ROOM_W] == room_of(
          count_at(acct_q_res_use, rel_que_s2[QIDX_W*lane+:QIDX_W])
        ) + room_of(
          count_at(acct_q_sh_use, rel_que_s2[QIDX_W*lane+:QIDX_W])
        ) && rel_cnt_qs_s2[ROOM_W*lane+:ROOM_W] == room_of(
          count_at(acct_q_sh_use, rel_que_s2[QIDX_W*lane+:QIDX_W])
        );
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          stage2_counts = stage2_counts && (!prev_eff[slot] ||
              (rel_grp_match_s2[4*lane+slot] ==
              (rel_grp_s2[GIDX_W*lane+:GIDX_W] == prev_grp[GIDX_W*slot+:GIDX_W]) &&
              rel_que_match_s2[4*lane+slot] ==
              (rel_que_s2[QIDX_W*lane+:QIDX_W] == prev_que[QIDX_W*slot+:QIDX_W])));
        end
      end
    end

    // lanes of one batch
    if (rel_valid_s2 == 2'b11) begin
      stage2_counts = stage2_counts &&
          rel_same_grp_s2 == (rel_grp_s2[0+:GIDX_W] == rel_grp_s2[GIDX_W+:GIDX_W]) &&
          rel_same_que_s2 == (rel_que_s2[0+:QIDX_W] == rel_que_s2[QIDX_W+:QIDX_W]) &&
          rel_len_pair_s2 == {1'b0, rel_len_s2[0+:LEN_W]} + {1'b0, rel_len_s2[LEN_W+:LEN_W]};
    end
  end

  // counts after the batch in S3, without wrapping
  function automatic [VAL_W-1:0] cells;
    input [LEN_W-1:0] value;
    input enable;
    begin
      cells = enable ? {{(VAL_W - LEN_W) {1'b0}}, value} : {VAL_W{1'b0}};
    end
  endfunction

  function automatic grp_hit;
    input integer slot;
    input [GIDX_W-1:0] index;
    begin
      grp_hit = prev_eff[slot] && prev_grp[GIDX_W*slot+:GIDX_W] == index;
    end
  endfunction

  function automatic que_hit;
    input integer slot;
    input [QIDX_W-1:0] index;
    begin
      que_hit = prev_eff[slot] && prev_que[QIDX_W*slot+:QIDX_W] == index;
    end
  endfunction

  // a count of S2 with the batch in S3 its match bits name, as the release decision forms it
  function automatic [VAL_W-1:0] forward;
    input [ROOM_W-1:0] count;
    input [NUM_SLOTS-1:0] hit;
    input [NUM_SLOTS*LEN_W-1:0] field;
    begin
      forward = {{(VAL_W - ROOM_W) {count[ROOM_W-1]}}, count} + cells(field[0+:LEN_W], hit[0]) +
          cells(field[LEN_W+:LEN_W], hit[1]) - cells(field[2*LEN_W+:LEN_W], hit[2]) -
          cells(field[3*LEN_W+:LEN_W], hit[3]);
    end
  endfunction

  // total of a group or queue after the batch in S3, formed as the release decision forms it
  function automatic [VAL_W-1:0] grp_total;
    input [GIDX_W-1:0] index;
    reg [NUM_SLOTS-1:0] hit;
    begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        hit[slot] = prev_eff[slot] && prev_grp[GIDX_W*slot+:GIDX_W] == index;
      end
      grp_total = forward(room_of(count_at(acct_g_res_use, index)) +
          room_of(count_at(acct_g_sh_use, index)) + room_of(count_at(acct_g_hr_use, index)), hit,
          prev_len);
    end
  endfunction

  function automatic [VAL_W-1:0] que_total;
    input [QIDX_W-1:0] index;
    reg [NUM_SLOTS-1:0] hit;
    begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        hit[slot] = prev_eff[slot] && prev_que[QIDX_W*slot+:QIDX_W] == index;
      end
      que_total = forward(room_of(count_at(acct_q_res_use, index)) +
          room_of(count_at(acct_q_sh_use, index)), hit, prev_len);
    end
  endfunction

  // the same totals with the parts of every slot in place of its length
  function automatic [VAL_W-1:0] slot_parts;
    input integer slot;
    input hit;
    input [NUM_SLOTS*LEN_W-1:0] first;
    input [NUM_SLOTS*LEN_W-1:0] second;
    input [NUM_SLOTS*LEN_W-1:0] third;
    begin
      slot_parts = cells(first[LEN_W*slot+:LEN_W], hit) + cells(second[LEN_W*slot+:LEN_W], hit) +
          cells(third[LEN_W*slot+:LEN_W], hit);
    end
  endfunction

  // Counts after the first slots of the batch, for every index, with the sum of the parts next
  // to them. Step 4 is the count after the whole batch, which every lemma names, and a lane
  // picks its own by its index. Each step is a wire of its own, so that the step tasks can cut
  // the step before and take the sums one slot at a time.
  genvar step;

  generate
    for (step = 0; step <= NUM_SLOTS; step = step + 1) begin : g_chain
      reg [NUM_GROUPS*VAL_W-1:0] gr;
      reg [NUM_GROUPS*VAL_W-1:0] gs;
      reg [NUM_GROUPS*VAL_W-1:0] gh;
      reg [NUM_GROUPS*VAL_W-1:0] gp;
      reg [NUM_QUEUES*VAL_W-1:0] qr;
      reg [NUM_QUEUES*VAL_W-1:0] qs;
      reg [NUM_QUEUES*VAL_W-1:0] qp;

      if (step == 0) begin : g_base
        always @(*) begin
          for (int index = 0; index < NUM_GROUPS; index++) begin
            gr[VAL_W*index+:VAL_W] = cells(count_at(acct_g_res_use, GIDX_W'(index)), 1'b1);
            gs[VAL_W*index+:VAL_W] = cells(count_at(acct_g_sh_use, GIDX_W'(index)), 1'b1);
            gh[VAL_W*index+:VAL_W] = cells(count_at(acct_g_hr_use, GIDX_W'(index)), 1'b1);
            gp[VAL_W*index+:VAL_W] = cells(count_at(acct_g_res_use, GIDX_W'(index)), 1'b1) +
                cells(count_at(acct_g_sh_use, GIDX_W'(index)), 1'b1) +
                cells(count_at(acct_g_hr_use, GIDX_W'(index)), 1'b1);
            qr[VAL_W*index+:VAL_W] = cells(count_at(acct_q_res_use, QIDX_W'(index)), 1'b1);
            qs[VAL_W*index+:VAL_W] = cells(count_at(acct_q_sh_use, QIDX_W'(index)), 1'b1);
            qp[VAL_W*index+:VAL_W] = cells(count_at(acct_q_res_use, QIDX_W'(index)), 1'b1) +
                cells(count_at(acct_q_sh_use, QIDX_W'(index)), 1'b1);
          end
        end
      end else begin : g_slot
        // charges add, returns subtract
        localparam SLOT = step - 1;

        function automatic [VAL_W-1:0] apply;
          input [VAL_W-1:0] value;
          input [VAL_W-1:0] cells_of_slot;
          begin
            apply = (SLOT < 2) ? value + cells_of_slot : value - cells_of_slot;
          end
        endfunction

        always @(*) begin
          for (int index = 0; index < NUM_GROUPS; index++) begin
            gr[VAL_W*index+:VAL_W] = apply(g_chain[step-1].gr[VAL_W*index+:VAL_W],
                cells(prev_gr[LEN_W*SLOT+:LEN_W], grp_hit(SLOT, GIDX_W'(index))));
            gs[VAL_W*index+:VAL_W] = apply(g_chain[step-1].gs[VAL_W*index+:VAL_W],
                cells(prev_gs[LEN_W*SLOT+:LEN_W], grp_hit(SLOT, GIDX_W'(index))));
            gh[VAL_W*index+:VAL_W] = apply(g_chain[step-1].gh[VAL_W*index+:VAL_W],
                cells(prev_gh[LEN_W*SLOT+:LEN_W], grp_hit(SLOT, GIDX_W'(index))));
            gp[VAL_W*index+:VAL_W] = apply(g_chain[step-1].gp[VAL_W*index+:VAL_W],
                slot_parts(SLOT, grp_hit(SLOT, GIDX_W'(index)), prev_gr, prev_gs, prev_gh));
            qr[VAL_W*index+:VAL_W] = apply(g_chain[step-1].qr[VAL_W*index+:VAL_W],
                cells(prev_qr[LEN_W*SLOT+:LEN_W], que_hit(SLOT, QIDX_W'(index))));
            qs[VAL_W*index+:VAL_W] = apply(g_chain[step-1].qs[VAL_W*index+:VAL_W],
                cells(prev_qs[LEN_W*SLOT+:LEN_W], que_hit(SLOT, QIDX_W'(index))));
            qp[VAL_W*index+:VAL_W] = apply(g_chain[step-1].qp[VAL_W*index+:VAL_W],
                slot_parts(SLOT, que_hit(SLOT, QIDX_W'(index)), prev_qr, prev_qs,
                {NUM_SLOTS * LEN_W{1'b0}}));
          end
        end
      end
    end
  endgenerate

  wire [NUM_GROUPS*VAL_W-1:0] gr_after = g_chain[NUM_SLOTS].gr;
  wire [NUM_GROUPS*VAL_W-1:0] gs_after = g_chain[NUM_SLOTS].gs;
  wire [NUM_GROUPS*VAL_W-1:0] gh_after = g_chain[NUM_SLOTS].gh;
  wire [NUM_QUEUES*VAL_W-1:0] qr_after = g_chain[NUM_SLOTS].qr;
  wire [NUM_QUEUES*VAL_W-1:0] qs_after = g_chain[NUM_SLOTS].qs;
  reg [NUM_GROUPS*VAL_W-1:0] gt_after;
  reg [NUM_QUEUES*VAL_W-1:0] qt_after;

  always @(*) begin
    for (int index = 0; index < NUM_GROUPS; index++) begin
      gt_after[VAL_W*index+:VAL_W] = grp_total(GIDX_W'(index));
      qt_after[VAL_W*index+:VAL_W] = que_total(QIDX_W'(index));
    end
  end

  function automatic [VAL_W-1:0] value_at;
    input [NUM_GROUPS*VAL_W-1:0] bus;
    input [GIDX_W-1:0] index;
    begin
      value_at = bus[VAL_W*index+:VAL_W];
    end
  endfunction

  // every total after the batch in S3 is the sum of its parts, for every group and queue
  reg totals_split;
  wire [NUM_SLOTS:0] parts_summed;

  always @(*) begin
    totals_split = 1'b1;
    for (int index = 0; index < NUM_GROUPS; index++) begin
      totals_split = totals_split &&
          gt_after[VAL_W*index+:VAL_W] == g_chain[NUM_SLOTS].gp[VAL_W*index+:VAL_W] &&
          qt_after[VAL_W*index+:VAL_W] == g_chain[NUM_SLOTS].qp[VAL_W*index+:VAL_W];
    end
  end

  function automatic summed;
    input [NUM_GROUPS*VAL_W-1:0] gr;
    input [NUM_GROUPS*VAL_W-1:0] gs;
    input [NUM_GROUPS*VAL_W-1:0] gh;
    input [NUM_GROUPS*VAL_W-1:0] gp;
    input [NUM_QUEUES*VAL_W-1:0] qr;
    input [NUM_QUEUES*VAL_W-1:0] qs;
    input [NUM_QUEUES*VAL_W-1:0] qp;
    begin
      summed = 1'b1;
      for (int index = 0; index < NUM_GROUPS; index++) begin
        summed = summed && gp[VAL_W*index+:VAL_W] == gr[VAL_W*index+:VAL_W] +
            gs[VAL_W*index+:VAL_W] + gh[VAL_W*index+:VAL_W] &&
            qp[VAL_W*index+:VAL_W] == qr[VAL_W*index+:VAL_W] + qs[VAL_W*index+:VAL_W];
      end
    end
  endfunction

  generate
    for (step = 0; step <= NUM_SLOTS; step = step + 1) begin : g_summed
      assign parts_summed[step] = summed(g_chain[step].gr, g_chain[step].gs, g_chain[step].gh,
          g_chain[step].gp, g_chain[step].qr, g_chain[step].qs, g_chain[step].qp);
    end
  endgenerate

  // the forwarded counts of every valid lane are the counts after the batch in S3, in the
  // order of the lane terms below
  reg [2*NUM_KINDS-1:0] forward_exact;

  always @(*) begin
    for (int lane = 0; lane < 2; lane++) begin
      forward_exact[2*KIND_GR+lane] = !rel_valid_s2[lane] || forward(
          rel_cnt_gt_s2[ROOM_W*lane+:ROOM_W], rel_grp_match_s2[4*lane+:4] & prev_eff, prev_len
      ) == value_at(gt_after, rel_grp_s2[GIDX_W*lane+:GIDX_W]);
      forward_exact[2*KIND_GS+lane] = !rel_valid_s2[lane] || forward(
          rel_cnt_gs_s2[ROOM_W*lane+:ROOM_W], rel_grp_match_s2[4*lane+:4] & prev_eff, prev_gs
      ) == value_at(gs_after, rel_grp_s2[GIDX_W*lane+:GIDX_W]);
      forward_exact[2*KIND_GH+lane] = !rel_valid_s2[lane] || forward(
          rel_cnt_gh_s2[ROOM_W*lane+:ROOM_W], rel_grp_match_s2[4*lane+:4] & prev_eff, prev_gh
      ) == value_at(gh_after, rel_grp_s2[GIDX_W*lane+:GIDX_W]);
      forward_exact[2*KIND_QR+lane] = !rel_valid_s2[lane] || forward(
          rel_cnt_qt_s2[ROOM_W*lane+:ROOM_W], rel_que_match_s2[4*lane+:4] & prev_eff, prev_len
      ) == value_at(qt_after, rel_que_s2[QIDX_W*lane+:QIDX_W]);
      forward_exact[2*KIND_QS+lane] = !rel_valid_s2[lane] || forward(
          rel_cnt_qs_s2[ROOM_W*lane+:ROOM_W], rel_que_match_s2[4*lane+:4] & prev_eff, prev_qs
      ) == value_at(qs_after, rel_que_s2[QIDX_W*lane+:QIDX_W]);
    end
  end

  // every counter after the batch in S3 lies within 0 to NUM_CELLS
  function automatic in_cells;
    input [VAL_W-1:0] value;
    begin
      in_cells = $signed(value) >= 0 && $signed(value) <= NUM_CELLS;
    end
  endfunction

  reg after_within;

  always @(*) begin
    after_within = 1'b1;
    for (int index = 0; index < NUM_GROUPS; index++) begin
      after_within = after_within && in_cells(gr_after[VAL_W*index+:VAL_W]) &&
          in_cells(gs_after[VAL_W*index+:VAL_W]) && in_cells(gh_after[VAL_W*index+:VAL_W]) &&
          in_cells(qr_after[VAL_W*index+:VAL_W]) && in_cells(qs_after[VAL_W*index+:VAL_W]);
    end
  end

  // the counters load the low bits of these counts
  wire [NUM_GROUPS*CNT_W-1:0] gr_next = u_commit.u_acct.g_res_next;
  wire [NUM_GROUPS*CNT_W-1:0] gs_next = u_commit.u_acct.g_sh_next;
  wire [NUM_GROUPS*CNT_W-1:0] gh_next = u_commit.u_acct.g_hr_next;
  wire [NUM_QUEUES*CNT_W-1:0] qr_next = u_commit.u_acct.q_res_next;
  wire [NUM_QUEUES*CNT_W-1:0] qs_next = u_commit.u_acct.q_sh_next;

  reg after_loaded;

  always @(*) begin
    after_loaded = 1'b1;
    for (int index = 0; index < NUM_GROUPS; index++) begin
      after_loaded = after_loaded &&
          count_at(gr_next, GIDX_W'(index)) == gr_after[VAL_W*index+:CNT_W] &&
          count_at(gs_next, GIDX_W'(index)) == gs_after[VAL_W*index+:CNT_W] &&
          count_at(gh_next, GIDX_W'(index)) == gh_after[VAL_W*index+:CNT_W] &&
          count_at(qr_next, QIDX_W'(index)) == qr_after[VAL_W*index+:CNT_W] &&
          count_at(qs_next, QIDX_W'(index)) == qs_after[VAL_W*index+:CNT_W];
    end
  end

  // release slots of the next batch
  wire [1:0] rel_eff_next = rst_n ? u_commit.u_adm.adm_rel_eff_s2 : 2'b00;
  wire [2*LEN_W-1:0] ret_gr = u_commit.u_adm.rel_gr_s2;
  wire [2*LEN_W-1:0] ret_gs = u_commit.u_adm.rel_gs_s2;
  wire [2*LEN_W-1:0] ret_gh = u_commit.u_adm.rel_gh_s2;
  wire [2*LEN_W-1:0] ret_qr = u_commit.u_adm.rel_qr_s2;
  wire [2*LEN_W-1:0] ret_qs = u_commit.u_adm.rel_qs_s2;

  // The return of one lane and kind against the count it leaves. Lane 1 adds the return of
  // lane 0 where both hit one counter, so the two terms of a lane pair cover the sum.
  function automatic returns_fit;
    input integer lane;
    input [2*GIDX_W-1:0] index;
    input [2*LEN_W-1:0] ret;
    input [VAL_W-1:0] count;
    reg [VAL_W-1:0] returned;
    begin
      returned = cells(ret[LEN_W*lane+:LEN_W], 1'b1);
      if (lane == 1 && rel_eff_next[0] && index[0+:GIDX_W] == index[GIDX_W+:GIDX_W]) begin
        returned = returned + cells(ret[0+:LEN_W], 1'b1);
      end
      returns_fit = !rel_eff_next[lane] || $signed(returned) <= $signed(count);
    end
  endfunction

  reg [2*NUM_KINDS-1:0] lane_fits;

  always @(*) begin
    for (int lane = 0; lane < 2; lane++) begin
      lane_fits[2*KIND_GR+lane] = returns_fit(lane, rel_grp_s2, ret_gr, value_at(
          gr_after, rel_grp_s2[GIDX_W*lane+:GIDX_W]));
      lane_fits[2*KIND_GS+lane] = returns_fit(lane, rel_grp_s2, ret_gs, value_at(
          gs_after, rel_grp_s2[GIDX_W*lane+:GIDX_W]));
      lane_fits[2*KIND_GH+lane] = returns_fit(lane, rel_grp_s2, ret_gh, value_at(
          gh_after, rel_grp_s2[GIDX_W*lane+:GIDX_W]));
      lane_fits[2*KIND_QR+lane] = returns_fit(lane, rel_que_s2, ret_qr, value_at(
          qr_after, rel_que_s2[QIDX_W*lane+:QIDX_W]));
      lane_fits[2*KIND_QS+lane] = returns_fit(lane, rel_que_s2, ret_qs, value_at(
          qs_after, rel_que_s2[QIDX_W*lane+:QIDX_W]));
    end
  end

  // the returns term of the next batch, as the proof of the counter bank assumes it
  reg [2*GIDX_W-1:0] rel_grp_next;
  reg [2*QIDX_W-1:0] rel_que_next;
  reg [2*LEN_W-1:0] rel_gr_next;
  reg [2*LEN_W-1:0] rel_gs_next;
  reg [2*LEN_W-1:0] rel_gh_next;
  reg [2*LEN_W-1:0] rel_qr_next;
  reg [2*LEN_W-1:0] rel_qs_next;

  always @(*) begin
    rel_grp_next = rel_grp;
    rel_que_next = rel_que;
    rel_gr_next = u_commit.adm_rel_gr_s3;
    rel_gs_next = u_commit.adm_rel_gs_s3;
    rel_gh_next = u_commit.adm_rel_gh_s3;
    rel_qr_next = u_commit.adm_rel_qr_s3;
    rel_qs_next = u_commit.adm_rel_qs_s3;
    for (int lane = 0; lane < 2; lane++) begin
      if (rel_valid_s2[lane]) begin
        rel_grp_next[GIDX_W*lane+:GIDX_W] = rel_grp_s2[GIDX_W*lane+:GIDX_W];
        rel_que_next[QIDX_W*lane+:QIDX_W] = rel_que_s2[QIDX_W*lane+:QIDX_W];
        rel_gr_next[LEN_W*lane+:LEN_W] = ret_gr[LEN_W*lane+:LEN_W];
        rel_gs_next[LEN_W*lane+:LEN_W] = ret_gs[LEN_W*lane+:LEN_W];
        rel_gh_next[LEN_W*lane+:LEN_W] = ret_gh[LEN_W*lane+:LEN_W];
        rel_qr_next[LEN_W*lane+:LEN_W] = ret_qr[LEN_W*lane+:LEN_W];
        rel_qs_next[LEN_W*lane+:LEN_W] = ret_qs[LEN_W*lane+:LEN_W];
      end
    end
  end

  wire unused_split_next;
  wire covered_next;
  wire unused_within_next;

  // the returns term reads the release slots only, so the enqueue slots are left empty
  bv_acct_update_contract #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PRIOS(NUM_PRIOS),
      .NUM_CELLS(NUM_CELLS)
  ) u_next_contract (
      .adm_enq_eff_s3     (2'b00),
      .adm_enq_grp_s3     ({2 * GIDX_W{1'b0}}),
      .adm_enq_que_s3     ({2 * QIDX_W{1'b0}}),
      .adm_enq_in_port_s3 ({2 * PIDX_W{1'b0}}),
      .adm_enq_out_port_s3({2 * PIDX_W{1'b0}}),
      .adm_enq_len_s3     ({2 * LEN_W{1'b0}}),
      .adm_enq_gr_s3      ({2 * LEN_W{1'b0}}),
      .adm_enq_gs_s3      ({2 * LEN_W{1'b0}}),
      .adm_enq_gh_s3      ({2 * LEN_W{1'b0}}),
      .adm_enq_qr_s3      ({2 * LEN_W{1'b0}}),
      .adm_enq_qs_s3      ({2 * LEN_W{1'b0}}),
      .adm_rel_eff_s3     (rel_eff_next),
      .adm_rel_grp_s3     (rel_grp_next),
      .adm_rel_que_s3     (rel_que_next),
      .adm_rel_in_port_s3 ({2 * PIDX_W{1'b0}}),
      .adm_rel_out_port_s3({2 * PIDX_W{1'b0}}),
      .adm_rel_len_s3     ({2 * LEN_W{1'b0}}),
      .adm_rel_gr_s3      (rel_gr_next),
      .adm_rel_gs_s3      (rel_gs_next),
      .adm_rel_gh_s3      (rel_gh_next),
      .adm_rel_qr_s3      (rel_qr_next),
      .adm_rel_qs_s3      (rel_qs_next),
      .acct_g_res_use     (gr_next),
      .acct_g_sh_use      (gs_next),
      .acct_g_hr_use      (gh_next),
      .acct_q_res_use     (qr_next),
      .acct_q_sh_use      (qs_next),
      .acct_in_total      (acct_in_total),
      .acct_out_total     (acct_out_total),
      .acct_in_sh_use     (acct_in_sh_use),
      .acct_out_sh_use    (acct_out_sh_use),
      .acct_hr_use        (acct_hr_use),
      .batch_split        (unused_split_next),
      .returns_covered    (covered_next),
      .next_within        (unused_within_next)
  );

  // Each task proves one lemma and assumes only proven contracts and the lemmas it needs. The
  // split of the batch in S3 and its counter bound are proven of that batch elsewhere.
  generate
    if (CHECK == C_HELPERS) begin : g_helpers
      always @(*) begin
        assert (stage1_counts);
        assert (stage2_counts);
      end
    end

    if (CHECK == C_FORWARD) begin : g_forward
      always @(*) begin
        assume (stage2_counts);
        assert (&forward_exact);
      end
    end

    if (CHECK == C_PARTS) begin : g_parts
      always @(*) begin
        if (KIND > 1) begin
          assume (parts_summed[KIND-1]);
        end
        assert (parts_summed[KIND]);
      end
    end

    if (CHECK == C_TOTALS || CHECK == C_BOUNDS) begin : g_batch
      wire batch_split;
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
          .batch_split        (batch_split),
          .returns_covered    (unused_covered),
          .next_within        (next_within)
      );

      always @(*) begin
        if (CHECK == C_TOTALS) begin
          assume (batch_split);
          assert (totals_split);
        end else begin
          assume (next_within);
          assert (after_within);
        end
      end
    end

    if (CHECK == C_NEXT) begin : g_next
      // the slot totals of the counter bank are cut and replaced by their proven contract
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

      always @(*) begin
        assert (after_loaded);
      end
    end

    if (CHECK == C_WINDOW || CHECK == C_LANE || CHECK == C_RETURNS) begin : g_release
      // the S2 release block is cut and replaced by its proven contract
      bv_adm_rls_contract #(
          .ROOM_W(ROOM_W),
          .PART_W(PART_W),
          .ASSUME(1)
      ) u_rls_contract (
          .rel_len_s2      (u_commit.u_adm.u_rls.rel_len_s2),
          .rel_len_pair_s2 (u_commit.u_adm.u_rls.rel_len_pair_s2),
          .rel_live_s2     (u_commit.u_adm.u_rls.rel_live_s2),
          .rel_cnt_gt_s2   (u_commit.u_adm.u_rls.rel_cnt_gt_s2),
          .rel_cnt_gh_s2   (u_commit.u_adm.u_rls.rel_cnt_gh_s2),
          .rel_cnt_gs_s2   (u_commit.u_adm.u_rls.rel_cnt_gs_s2),
          .rel_cnt_qt_s2   (u_commit.u_adm.u_rls.rel_cnt_qt_s2),
          .rel_cnt_qs_s2   (u_commit.u_adm.u_rls.rel_cnt_qs_s2),
          .rel_grp_match_s2(u_commit.u_adm.u_rls.rel_grp_match_s2),
          .rel_que_match_s2(u_commit.u_adm.u_rls.rel_que_match_s2),
          .rel_same_grp_s2 (u_commit.u_adm.u_rls.rel_same_grp_s2),
          .rel_same_que_s2 (u_commit.u_adm.u_rls.rel_same_que_s2),
          .prev_enq_eff    (u_commit.u_adm.u_rls.prev_enq_eff),
          .prev_enq_len    (u_commit.u_adm.u_rls.prev_enq_len),
          .prev_enq_gs     (u_commit.u_adm.u_rls.prev_enq_gs),
          .prev_enq_gh     (u_commit.u_adm.u_rls.prev_enq_gh),
          .prev_enq_qs     (u_commit.u_adm.u_rls.prev_enq_qs),
          .prev_rel_eff    (u_commit.u_adm.u_rls.prev_rel_eff),
          .prev_rel_len    (u_commit.u_adm.u_rls.prev_rel_len),
          .prev_rel_gs     (u_commit.u_adm.u_rls.prev_rel_gs),
          .prev_rel_gh     (u_commit.u_adm.u_rls.prev_rel_gh),
          .prev_rel_qs     (u_commit.u_adm.u_rls.prev_rel_qs),
          .rel_fine_s2     (u_commit.u_adm.u_rls.rel_fine_s2),
          .rel_count_err_s2(u_commit.u_adm.u_rls.rel_count_err_s2),
          .rel_gr_s2       (u_commit.u_adm.u_rls.rel_gr_s2),
          .rel_gs_s2       (u_commit.u_adm.u_rls.rel_gs_s2),
          .rel_gh_s2       (u_commit.u_adm.u_rls.rel_gh_s2),
          .rel_qr_s2       (u_commit.u_adm.u_rls.rel_qr_s2),
          .rel_qs_s2       (u_commit.u_adm.u_rls.rel_qs_s2)
      );

      always @(*) begin
        assume (stage2_counts);
        assume (&forward_exact);
        assume (totals_split);
        assume (parts_summed[NUM_SLOTS]);
        assume (after_within);
        if (CHECK == C_WINDOW) begin
          assert (u_rls_contract.in_domain);
        end else begin
          assume (u_rls_contract.in_domain);
        end
        if (CHECK == C_LANE) begin
          assert (lane_fits[2*KIND+LANE]);
        end
        if (CHECK == C_RETURNS) begin
          assume (after_loaded);
          assume (&lane_fits);
          assert (covered_next);
        end
      end
    end
  endgenerate

endmodule
