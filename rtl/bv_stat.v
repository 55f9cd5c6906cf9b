module bv_stat (
    clk,
    rst_n,
    cfg_cg_force,
    adm_drop_valid_s3,
    adm_drop_queue_s3,
    adm_hovf_valid_s3,
    adm_hovf_group_s3,
    ecn_mark_valid_s5,
    ecn_mark_queue_s5,
    pfc_xoff,
    csr_stat_req,
    csr_stat_index,
    stat_csr_ack,
    stat_csr_data,
    stat_init_done,
    pwr_stat_acc_en,
    pwr_stat_bank_en
);

  parameter NUM_PORTS = 4;
  parameter NUM_PRIOS = 8;
  parameter NUM_CELLS = 16384;

  `include "bv_defs.vh"
  `include "bv_widths.vh"

  localparam NUM_LANES = 2;
  localparam EVENT_W = 2;
  localparam EVENT_RATE = 2;
  localparam SCAN_PERIOD = NUM_STAT + (NUM_STAT + 1) / 2;
  localparam ACC_W = $clog2(EVENT_RATE * SCAN_PERIOD + 1) + 1;
  localparam DROP_BASE = 0;
  localparam MARK_BASE = NUM_QUEUES;
  localparam XOFF_BASE = 2 * NUM_QUEUES;
  localparam HOVF_BASE = 2 * NUM_QUEUES + NUM_GROUPS;
  localparam [31:0] LAST_STAT = NUM_STAT - 1;
  localparam [STAT_IDX_W-1:0] LAST_ENTRY = LAST_STAT[STAT_IDX_W-1:0];
  localparam [STAT_W-1:0] STAT_MAX = {STAT_W{1'b1}};

  input clk;
  input rst_n;
  input cfg_cg_force;
  input [NUM_LANES-1:0] adm_drop_valid_s3;
  input [NUM_LANES*QIDX_W-1:0] adm_drop_queue_s3;
  input [NUM_LANES-1:0] adm_hovf_valid_s3;
  input [NUM_LANES*GIDX_W-1:0] adm_hovf_group_s3;
  input [NUM_LANES-1:0] ecn_mark_valid_s5;
  input [NUM_LANES*QIDX_W-1:0] ecn_mark_queue_s5;
  input [NUM_GROUPS-1:0] pfc_xoff;
  input csr_stat_req;
  input [STAT_IDX_W-1:0] csr_stat_index;
  output stat_csr_ack;
  output [STAT_W-1:0] stat_csr_data;
  output stat_init_done;
  input [NUM_STAT-1:0] pwr_stat_acc_en;
  input pwr_stat_bank_en;

  // bank sweep after reset, written through the write-back stage so that the
  // bank sees its write address and enable straight from registers
  reg sweep_active;
  reg wb_valid;
  reg [STAT_IDX_W-1:0] wb_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active <= 1'b1;
    end else if (sweep_active && (wb_index == LAST_ENTRY)) begin
      sweep_active <= 1'b0;
    end
  end

  assign stat_init_done = !sweep_active;

  // apb request, one at a time
  reg  req_taken;
  wire apb_issue;

  assign apb_issue = csr_stat_req && !req_taken && !sweep_active;

  // flush pointer
  reg [STAT_IDX_W-1:0] flush_ptr;
  wire slot_free;

  assign slot_free = !sweep_active && !apb_issue;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_ptr <= {STAT_IDX_W{1'b0}};
    end else if (slot_free) begin
      flush_ptr <= (flush_ptr == LAST_ENTRY) ? {STAT_IDX_W{1'b0}} : flush_ptr + 1'b1;
    end
  end

  // bank control, clocked from an issue to the acknowledge
  wire [NUM_STAT-1:0] acc_request;
  wire flush_pending;
  reg fwd_hit;
  reg ack_q;
  wire bank_gate_en;
  wire bank_gclk;

  assign flush_pending = acc_request[flush_ptr];
  assign bank_gate_en = pwr_stat_bank_en || sweep_active || flush_pending || wb_valid ||
      fwd_hit || ack_q;

  bv_clk_gate u_bank_gate (
      .clk(clk),
      .en(bank_gate_en),
      .test_en(1'b0),
      .gclk(bank_gclk)
  );

  // request taken
  always @(posedge bank_gclk or negedge rst_n) begin
    if (!rst_n) begin
      req_taken <= 1'b0;
    end else if (apb_issue || stat_csr_ack) begin
      req_taken <= apb_issue;
    end
  end

  // events per entry and cycle
  wire [NUM_STAT*EVENT_W-1:0] entry_events;

  genvar queue;
  generate
    for (queue = 0; queue < NUM_QUEUES; queue = queue + 1) begin : g_queue
      localparam [QIDX_W-1:0] QUEUE_ID = queue;

      wire [NUM_LANES-1:0] drop_hit;
      wire [NUM_LANES-1:0] mark_hit;

      assign drop_hit[0] = adm_drop_valid_s3[0] && (adm_drop_queue_s3[0+:QIDX_W] == QUEUE_ID);
      assign drop_hit[1] = adm_drop_valid_s3[1] && (adm_drop_queue_s3[QIDX_W+:QIDX_W] == QUEUE_ID);
      assign mark_hit[0] = ecn_mark_valid_s5[0] && (ecn_mark_queue_s5[0+:QIDX_W] == QUEUE_ID);
      assign mark_hit[1] = ecn_mark_valid_s5[1] && (ecn_mark_queue_s5[QIDX_W+:QIDX_W] == QUEUE_ID);

      assign entry_events[(DROP_BASE+queue)*EVENT_W+:EVENT_W] =
          {1'b0, drop_hit[0]} + {1'b0, drop_hit[1]};
      assign entry_events[(MARK_BASE+queue)*EVENT_W+:EVENT_W] =
          {1'b0, mark_hit[0]} + {1'b0, mark_hit[1]};
    end
  endgenerate

  genvar group;
  generate
    for (group = 0; group < NUM_GROUPS; group = group + 1) begin : g_group
      localparam [GIDX_W-1:0] GROUP_ID = group;

      wire [NUM_LANES-1:0] hovf_hit;

      assign hovf_hit[0] = adm_hovf_valid_s3[0] && (adm_hovf_group_s3[0+:GIDX_W] == GROUP_ID);
      assign hovf_hit[1] = adm_hovf_valid_s3[1] && (adm_hovf_group_s3[GIDX_W+:GIDX_W] == GROUP_ID);

      assign entry_events[(XOFF_BASE+group)*EVENT_W+:EVENT_W] = {1'b0, pfc_xoff[group]};
      assign entry_events[(HOVF_BASE+group)*EVENT_W+:EVENT_W] =
          {1'b0, hovf_hit[0]} + {1'b0, hovf_hit[1]};
    end
  endgenerate

  // accumulators
  wire [NUM_STAT*ACC_W-1:0] acc_flat;
  wire [NUM_STAT-1:0] acc_clear;
  wire [NUM_STAT-1:0] acc_update;
  wire [NUM_STAT-1:0] acc_gate_en;

  genvar entry;
  generate
    for (entry = 0; entry < NUM_STAT; entry = entry + 1) begin : g_entry
      localparam [STAT_IDX_W-1:0] ENTRY_ID = entry;

      wire [EVENT_W-1:0] events;
      wire [  ACC_W-1:0] acc_base;
      wire               acc_gclk;
      reg  [  ACC_W-1:0] acc_q;

      assign events = entry_events[entry*EVENT_W+:EVENT_W];
      assign acc_base = acc_clear[entry] ? {ACC_W{1'b0}} : acc_q;

      // decoded here to keep the pointer mux off the clear path
      assign acc_request[entry] = acc_q[ACC_W-1];
      assign acc_clear[entry] = (apb_issue && (csr_stat_index == ENTRY_ID)) ||
          (slot_free && (flush_ptr == ENTRY_ID) && acc_request[entry]);
      assign acc_update[entry] = acc_clear[entry] || (events != {EVENT_W{1'b0}});

      // the flush clear is decoded here from registers, as bv_pwr sees no pointer
      assign acc_gate_en[entry] = pwr_stat_acc_en[entry] ||
          ((flush_ptr == ENTRY_ID) && acc_request[entry]);

      bv_clk_gate u_acc_gate (
          .clk(clk),
          .en(acc_gate_en[entry]),
          .test_en(1'b0),
          .gclk(acc_gclk)
      );

      always @(posedge acc_gclk or negedge rst_n) begin
        if (!rst_n) begin
          acc_q <= {ACC_W{1'b0}};
        end else if (acc_update[entry]) begin
          acc_q <= acc_base + {{(ACC_W - EVENT_W) {1'b0}}, events};
        end
      end

      assign acc_flat[entry*ACC_W+:ACC_W] = acc_q;
    end
  endgenerate

  // issue, one bank operation per cycle
  wire flush_issue;
  wire op_issue;
  wire [STAT_IDX_W-1:0] op_index;

  assign flush_issue = slot_free && flush_pending;
  assign op_issue = apb_issue || flush_issue;
  assign op_index = apb_issue ? csr_stat_index : flush_ptr;

  // write-back stage, which also walks the sweep
  reg wb_read;

  always @(posedge bank_gclk or negedge rst_n) begin
    if (!rst_n) begin
      wb_valid <= 1'b1;
      wb_read  <= 1'b0;
    end else if (sweep_active || op_issue || wb_valid) begin
      wb_valid <= sweep_active ? (wb_index != LAST_ENTRY) : op_issue;
      wb_read  <= apb_issue;
    end
  end

  always @(posedge bank_gclk or negedge rst_n) begin
    if (!rst_n) begin
      wb_index <= {STAT_IDX_W{1'b0}};
    end else if (sweep_active || op_issue) begin
      wb_index <= sweep_active ? wb_index + 1'b1 : op_index;
    end
  end

  reg [ACC_W-1:0] wb_snapshot;

  always @(posedge bank_gclk) begin
    if (op_issue) begin
      wb_snapshot <= acc_flat[op_index*ACC_W+:ACC_W];
    end
  end

  // A read of the entry written in the same cycle cannot see that write, so the
  // written word is forwarded to the operation that made the read.
  wire fwd_next;
  reg [STAT_W-1:0] fwd_word;
  wire [STAT_W-1:0] wb_word;

  assign fwd_next = op_issue && wb_valid && (wb_index == op_index);

  always @(posedge bank_gclk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_hit <= 1'b0;
    end else if (op_issue || fwd_hit) begin
      fwd_hit <= fwd_next;
    end
  end

  always @(posedge bank_gclk) begin
    if (fwd_next) begin
      fwd_word <= wb_word;
    end
  end

  // entry plus snapshot, saturated
  wire [STAT_W-1:0] bank_rd_data;
  wire [STAT_W-1:0] wb_base;
  wire [  STAT_W:0] wb_sum;
  wire [STAT_W-1:0] wb_total;

  assign wb_base  = fwd_hit ? fwd_word : bank_rd_data;
  assign wb_sum   = {1'b0, wb_base} + {{(STAT_W + 1 - ACC_W) {1'b0}}, wb_snapshot};
  assign wb_total = wb_sum[STAT_W] ? STAT_MAX : wb_sum[STAT_W-1:0];
  assign wb_word  = wb_read ? {STAT_W{1'b0}} : wb_total;

  // bank
  wire bank_wr_en;
  wire [STAT_IDX_W-1:0] bank_wr_addr;
  wire [STAT_W-1:0] bank_wr_data;

  assign bank_wr_en   = wb_valid;
  assign bank_wr_addr = wb_index;
  assign bank_wr_data = sweep_active ? {STAT_W{1'b0}} : wb_word;

  bv_ram_1r1w #(
      .WIDTH(STAT_W),
      .DEPTH(NUM_STAT)
  ) u_bank (
      .clk(clk),
      .gate_force(cfg_cg_force),
      .wr_en(bank_wr_en),
      .wr_addr(bank_wr_addr),
      .wr_data(bank_wr_data),
      .rd_en(op_issue),
      .rd_addr(op_index),
      .rd_data(bank_rd_data)
  );

  // read result
  reg [STAT_W-1:0] data_q;

  always @(posedge bank_gclk or negedge rst_n) begin
    if (!rst_n) begin
      ack_q <= 1'b0;
    end else if ((wb_valid && wb_read) || ack_q) begin
      ack_q <= wb_valid && wb_read;
    end
  end

  always @(posedge bank_gclk) begin
    if (wb_valid && wb_read) begin
      data_q <= wb_total;
    end
  end

  assign stat_csr_ack  = ack_q;
  assign stat_csr_data = data_q;

endmodule
