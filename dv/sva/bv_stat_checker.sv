module bv_stat_checker (
    clk,
    rst_n,
    csr_stat_req,
    csr_stat_index,
    stat_csr_ack,
    stat_init_done,
    acc_flat,
    acc_clear,
    apb_issue,
    flush_issue,
    sweep_active,
    bank_wr_en,
    bank_wr_addr
);

  parameter NUM_PORTS = 4;
  parameter NUM_PRIOS = 8;
  parameter NUM_CELLS = 16384;

  // shared include, most of its constants belong to other units
  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_widths.vh"
  /* verilator lint_on UNUSEDPARAM */

  // accumulator bound of the width proof
  localparam EVENT_RATE = 2;
  localparam SCAN_PERIOD = NUM_STAT + (NUM_STAT + 1) / 2;
  localparam ACC_W = $clog2(EVENT_RATE * SCAN_PERIOD + 1) + 1;
  localparam [31:0] ACC_LIMIT_WORD = (1 << (ACC_W - 1)) - 1 + EVENT_RATE * SCAN_PERIOD;
  localparam [ACC_W-1:0] ACC_LIMIT = ACC_LIMIT_WORD[ACC_W-1:0];
  localparam COUNT_W = 16;
  localparam [31:0] INIT_LIMIT_WORD = NUM_STAT + 8;
  localparam [COUNT_W-1:0] INIT_LIMIT = INIT_LIMIT_WORD[COUNT_W-1:0];
  localparam [COUNT_W-1:0] ACK_LIMIT = 6;
  localparam [31:0] LAST_STAT = NUM_STAT - 1;
  localparam [STAT_IDX_W-1:0] LAST_ENTRY = LAST_STAT[STAT_IDX_W-1:0];
  // a bank up to this size is built from flops
  localparam FLOP_BITS = 4096;

  input clk;
  input rst_n;
  input csr_stat_req;
  input [STAT_IDX_W-1:0] csr_stat_index;
  input stat_csr_ack;
  input stat_init_done;
  input [NUM_STAT*ACC_W-1:0] acc_flat;
  input [NUM_STAT-1:0] acc_clear;
  input apb_issue;
  input flush_issue;
  input sweep_active;
  input bank_wr_en;
  input [STAT_IDX_W-1:0] bank_wr_addr;

  // entries written by the sweep
  reg [NUM_STAT-1:0] swept;

  // flops start random in simulation, so nothing is checked before the first reset
  reg reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swept <= {NUM_STAT{1'b0}};
    end else if (sweep_active && bank_wr_en) begin
      swept[bank_wr_addr] <= 1'b1;
    end
  end

  // cycles since reset and cycles waiting for an acknowledge
  reg [COUNT_W-1:0] init_cycles;
  reg [COUNT_W-1:0] wait_cycles;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_cycles <= {COUNT_W{1'b0}};
    end else if (!stat_init_done) begin
      init_cycles <= init_cycles + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_cycles <= {COUNT_W{1'b0}};
    end else begin
      wait_cycles <= (csr_stat_req && !stat_csr_ack) ? wait_cycles + 1'b1 : {COUNT_W{1'b0}};
    end
  end

  // one edge seen since reset, so the history registers are valid
  reg settled;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled <= 1'b0;
    end else begin
      settled <= 1'b1;
    end
  end

  // Input history is kept in plain registers rather than $past, because $past
  // of a net declared inside a generate loop returned another iteration's
  // value in simulation.
  reg req_prev;
  reg ack_prev;
  reg init_done_prev;
  reg [STAT_IDX_W-1:0] index_prev;

  always @(posedge clk) begin
    req_prev <= csr_stat_req;
    ack_prev <= stat_csr_ack;
    init_done_prev <= stat_init_done;
    index_prev <= csr_stat_index;
  end

  // disable iff samples the asynchronous reset, which is intended here
  /* verilator lint_off SYNCASYNCNET */

  // one operation per cycle on the bank
  a_one_operation :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(apb_issue && flush_issue));

  a_no_operation_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) sweep_active |-> !apb_issue && !flush_issue);

  // reset sweep
  a_sweep_complete :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) stat_init_done |-> &swept);

  a_init_time :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !stat_init_done |-> init_cycles < INIT_LIMIT);

  a_init_stays :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      settled && init_done_prev |-> stat_init_done);

  // request handshake
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      settled && req_prev && !ack_prev |-> csr_stat_req && csr_stat_index == index_prev);

  a_req_drop :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) settled && ack_prev |-> !csr_stat_req);

  generate
    if (NUM_STAT < (1 << STAT_IDX_W)) begin : g_index_range
      a_index_range :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
          csr_stat_req |-> csr_stat_index <= LAST_ENTRY);
    end
  endgenerate

  a_ack_answers :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) stat_csr_ack |-> csr_stat_req);

  a_ack_time :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) stat_init_done |-> wait_cycles < ACK_LIMIT);

  c_read_meets_flush :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) flush_issue ##1 apb_issue);

  // accumulators
  genvar entry;
  generate
    for (entry = 0; entry < NUM_STAT; entry = entry + 1) begin : g_entry
      wire [ACC_W-1:0] acc;
      reg [ACC_W-1:0] acc_prev;
      reg clear_prev;

      assign acc = acc_flat[entry*ACC_W+:ACC_W];

      always @(posedge clk) begin
        acc_prev   <= acc;
        clear_prev <= acc_clear[entry];
      end

      a_acc_limit :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) acc <= ACC_LIMIT);

      a_acc_no_wrap :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
          settled && !clear_prev |-> acc >= acc_prev);
    end
  endgenerate

  // bank words, read from the wrapper by name, because each build has only
  // one of the two storage blocks
  generate
    if (STAT_W * NUM_STAT <= FLOP_BITS) begin : g_bank_flops
      wire [NUM_STAT*STAT_W-1:0] words;
      wire [NUM_STAT-1:0] word_gate_en;
      wire [NUM_STAT-1:0] word_write;

      assign words = u_bank.g_flops.words;
      assign word_gate_en = u_bank.g_flops.word_gate_en;

      for (entry = 0; entry < NUM_STAT; entry = entry + 1) begin : g_word
        localparam [STAT_IDX_W-1:0] ENTRY_ID = entry;

        reg [STAT_W-1:0] word_prev;
        reg write_prev;

        assign word_write[entry] = bank_wr_en && (bank_wr_addr == ENTRY_ID);

        always @(posedge clk) begin
          word_prev  <= words[entry*STAT_W+:STAT_W];
          write_prev <= word_write[entry];
        end

        a_word_written :
        assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
            settled && words[entry*STAT_W+:STAT_W] != word_prev |-> write_prev);
      end

      // every word behind its own gate
      bv_pwr_checker #(
          .GROUPS(NUM_STAT),
          .WIDTH (STAT_W)
      ) u_pwr_word_checker (
          .clk(clk),
          .rst_n(rst_n),
          .gate_en(word_gate_en),
          .update(word_write),
          .state(words)
      );
    end else begin : g_bank_array
      for (entry = 0; entry < NUM_STAT; entry = entry + 1) begin : g_word
        localparam [STAT_IDX_W-1:0] ENTRY_ID = entry;

        wire [STAT_W-1:0] word;
        reg [STAT_W-1:0] word_prev;
        reg write_prev;

        assign word = u_bank.g_array.mem[entry];

        always @(posedge clk) begin
          word_prev  <= word;
          write_prev <= bank_wr_en && (bank_wr_addr == ENTRY_ID);
        end

        a_word_written :
        assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
            settled && word != word_prev |-> write_prev);
      end
    end
  endgenerate

endmodule

bind bv_stat bv_stat_checker #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_PRIOS(NUM_PRIOS),
    .NUM_CELLS(NUM_CELLS)
) u_bv_stat_checker (
    .clk(clk),
    .rst_n(rst_n),
    .csr_stat_req(csr_stat_req),
    .csr_stat_index(csr_stat_index),
    .stat_csr_ack(stat_csr_ack),
    .stat_init_done(stat_init_done),
    .acc_flat(acc_flat),
    .acc_clear(acc_clear),
    .apb_issue(apb_issue),
    .flush_issue(flush_issue),
    .sweep_active(sweep_active),
    .bank_wr_en(bank_wr_en),
    .bank_wr_addr(bank_wr_addr)
);

// bank read register
bind bv_stat bv_pwr_checker #(
    .GROUPS(1),
    .WIDTH (STAT_W)
) u_pwr_read_checker (
    .clk(clk),
    .rst_n(rst_n),
    .gate_en(u_bank.u_rd_gate.en),
    .update(op_issue),
    .state(u_bank.rd_data)
);
