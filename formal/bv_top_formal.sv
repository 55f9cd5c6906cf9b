`ifndef TOP_LANES
`define TOP_LANES 4'b1111
`endif

module bv_top_formal (
    clk_core,
    rst_core_n,
    enq0_valid,
    enq0_in_port,
    enq0_prio,
    enq0_out_port,
    enq0_queue,
    enq0_len,
    enq0_tag,
    enq1_valid,
    enq1_in_port,
    enq1_prio,
    enq1_out_port,
    enq1_queue,
    enq1_len,
    enq1_tag,
    vrd0_ready,
    vrd1_ready,
    rel0_valid,
    rel0_in_port,
    rel0_prio,
    rel0_out_port,
    rel0_queue,
    rel0_len,
    rel0_ect,
    rel0_tag,
    rel1_valid,
    rel1_in_port,
    rel1_prio,
    rel1_out_port,
    rel1_queue,
    rel1_len,
    rel1_ect,
    rel1_tag,
    rsp0_ready,
    rsp1_ready,
    pfc_ready,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    watch_pick
);

  localparam NUM_PORTS = 2;
  localparam NUM_PRIOS = 2;
  localparam NUM_CELLS = 32;

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_widths.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam STRB_W = APB_DATA_W / 8;

  // lanes checked, enq0, enq1, rel0 and rel1 from bit 0
  localparam [3:0] CHECKED = `TOP_LANES;

  input wire clk_core;
  input wire rst_core_n;
  input wire enq0_valid;
  input wire [PORT_W-1:0] enq0_in_port;
  input wire [PRIO_W-1:0] enq0_prio;
  input wire [PORT_W-1:0] enq0_out_port;
  input wire [PRIO_W-1:0] enq0_queue;
  input wire [LEN_W-1:0] enq0_len;
  input wire [TAG_W-1:0] enq0_tag;
  input wire enq1_valid;
  input wire [PORT_W-1:0] enq1_in_port;
  input wire [PRIO_W-1:0] enq1_prio;
  input wire [PORT_W-1:0] enq1_out_port;
  input wire [PRIO_W-1:0] enq1_queue;
  input wire [LEN_W-1:0] enq1_len;
  input wire [TAG_W-1:0] enq1_tag;
  input wire vrd0_ready;
  input wire vrd1_ready;
  input wire rel0_valid;
  input wire [PORT_W-1:0] rel0_in_port;
  input wire [PRIO_W-1:0] rel0_prio;
  input wire [PORT_W-1:0] rel0_out_port;
  input wire [PRIO_W-1:0] rel0_queue;
  input wire [LEN_W-1:0] rel0_len;
  input wire rel0_ect;
  input wire [TAG_W-1:0] rel0_tag;
  input wire rel1_valid;
  input wire [PORT_W-1:0] rel1_in_port;
  input wire [PRIO_W-1:0] rel1_prio;
  input wire [PORT_W-1:0] rel1_out_port;
  input wire [PRIO_W-1:0] rel1_queue;
  input wire [LEN_W-1:0] rel1_len;
  input wire rel1_ect;
  input wire [TAG_W-1:0] rel1_tag;
  input wire rsp0_ready;
  input wire rsp1_ready;
  input wire [NUM_PORTS-1:0] pfc_ready;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [APB_ADDR_W-1:0] paddr;
  input wire [APB_DATA_W-1:0] pwdata;
  input wire [STRB_W-1:0] pstrb;
  input wire [2:0] pprot;
  input wire [3:0] watch_pick;

  wire irq;
  wire enq0_ready;
  wire enq1_ready;
  wire vrd0_valid;
  wire [TAG_W-1:0] vrd0_tag;
  wire vrd0_admit;
  wire [REASON_W-1:0] vrd0_reason;
  wire vrd1_valid;
  wire [TAG_W-1:0] vrd1_tag;
  wire vrd1_admit;
  wire [REASON_W-1:0] vrd1_reason;
  wire rel0_ready;
  wire rel1_ready;
  wire rsp0_valid;
  wire [TAG_W-1:0] rsp0_tag;
  wire rsp0_mark;
  wire [RERR_W-1:0] rsp0_error;
  wire rsp1_valid;
  wire [TAG_W-1:0] rsp1_tag;
  wire rsp1_mark;
  wire [RERR_W-1:0] rsp1_error;
  wire [NUM_PORTS-1:0] pfc_valid;
  wire [NUM_PORTS*PFC_CLASSES-1:0] pfc_class_en;
  wire [NUM_PORTS*PFC_CLASSES*QUANTA_W-1:0] pfc_quanta;
  wire [APB_DATA_W-1:0] prdata;
  wire pready;
  wire pslverr;

  bv_top #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PRIOS(NUM_PRIOS),
      .NUM_CELLS(NUM_CELLS)
  ) u_top (
      .clk_core     (clk_core),
      .rst_core_n   (rst_core_n),
      .irq          (irq),
      .enq0_valid   (enq0_valid),
      .enq0_ready   (enq0_ready),
      .enq0_in_port (enq0_in_port),
      .enq0_prio    (enq0_prio),
      .enq0_out_port(enq0_out_port),
      .enq0_queue   (enq0_queue),
      .enq0_len     (enq0_len),
      .enq0_tag     (enq0_tag),
      .enq1_valid   (enq1_valid),
      .enq1_ready   (enq1_ready),
      .enq1_in_port (enq1_in_port),
      .enq1_prio    (enq1_prio),
      .enq1_out_port(enq1_out_port),
      .enq1_queue   (enq1_queue),
      .enq1_len     (enq1_len),
      .enq1_tag     (enq1_tag),
      .vrd0_valid   (vrd0_valid),
      .vrd0_ready   (vrd0_ready),
      .vrd0_tag     (vrd0_tag),
      .vrd0_admit   (vrd0_admit),
      .vrd0_reason  (vrd0_reason),
      .vrd1_valid   (vrd1_valid),
      .vrd1_ready   (vrd1_ready),
      .vrd1_tag     (vrd1_tag),
      .vrd1_admit   (vrd1_admit),
      .vrd1_reason  (vrd1_reason),
      .rel0_valid   (rel0_valid),
      .rel0_ready   (rel0_ready),
      .rel0_in_port (rel0_in_port),
      .rel0_prio    (rel0_prio),
      .rel0_out_port(rel0_out_port),
      .rel0_queue   (rel0_queue),
      .rel0_len     (rel0_len),
      .rel0_ect     (rel0_ect),
      .rel0_tag     (rel0_tag),
      .rel1_valid   (rel1_valid),
      .rel1_ready   (rel1_ready),
      .rel1_in_port (rel1_in_port),
      .rel1_prio    (rel1_prio),
      .rel1_out_port(rel1_out_port),
      .rel1_queue   (rel1_queue),
      .rel1_len     (rel1_len),
      .rel1_ect     (rel1_ect),
      .rel1_tag     (rel1_tag),
      .rsp0_valid   (rsp0_valid),
      .rsp0_ready   (rsp0_ready),
      .rsp0_tag     (rsp0_tag),
      .rsp0_mark    (rsp0_mark),
      .rsp0_error   (rsp0_error),
      .rsp1_valid   (rsp1_valid),
      .rsp1_ready   (rsp1_ready),
      .rsp1_tag     (rsp1_tag),
      .rsp1_mark    (rsp1_mark),
      .rsp1_error   (rsp1_error),
      .pfc_valid    (pfc_valid),
      .pfc_ready    (pfc_ready),
      .pfc_class_en (pfc_class_en),
      .pfc_quanta   (pfc_quanta),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr)
  );

  // reset in the first cycle only
  reg started = 1'b0;

  always @(posedge clk_core) begin
    started <= 1'b1;
  end

  always @(*) begin
    assume (rst_core_n == started);
  end

  // one task checks the ready after reset, the others the order and latency of the answers
`ifdef TOP_READY
  localparam READY_ONLY = 1;
`else
  localparam READY_ONLY = 0;
`endif

  // edges since the release of reset, saturating
  localparam UP_W = 5;

  // ready is due this many edges after the release of reset
  localparam [UP_W-1:0] READY_AFTER = NUM_STAT + 8;

  reg [UP_W-1:0] up_cycles;

  always @(posedge clk_core) begin
    if (!rst_core_n) begin
      up_cycles <= {UP_W{1'b0}};
    end else if (up_cycles != {UP_W{1'b1}}) begin
      up_cycles <= up_cycles + 1'b1;
    end
  end

  wire ready_due = up_cycles >= READY_AFTER;

  // the statistics bank was ready in the previous cycle
  reg  init_seen;

  always @(posedge clk_core) begin
    init_seen <= rst_core_n && u_top.stat_init_done;
  end

  // and stays ready until the next reset
  always @(*) begin
    if (started && rst_core_n && !READY_ONLY) begin
      assert (!init_seen || u_top.stat_init_done);
    end
  end


  // every lane against its own output, latencies of the interface specification
  localparam VRD_W = TAG_W + 1 + REASON_W;
  localparam RSP_W = TAG_W + 1 + RERR_W;

  genvar lane;
  genvar slot;
  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_enq
      wire [5*TAG_W-1:0] store_tag;

      for (slot = 0; slot < 5; slot = slot + 1) begin : g_slot
        assign store_tag[TAG_W*slot+:TAG_W] =
            u_top.u_lanes.g_enq[lane].u_lane.u_fifo.store_flat[VRD_W*slot+VRD_W-1-:TAG_W];
      end

      if (CHECKED[lane]) begin : g_check
        bv_lane_formal #(
            .TAG_W      (TAG_W),
            .LATENCY    (4),
            .READY_ONLY (READY_ONLY),
            .STORE_DEPTH(5),
            .PTR_W      (3),
            .COUNT_W    (3),
            .CREDIT_W   (3)
        ) u_lane (
            .clk(clk_core),
            .rst_n(rst_core_n),
            .pick(watch_pick[lane]),
            .in_valid(lane ? enq1_valid : enq0_valid),
            .in_ready(lane ? enq1_ready : enq0_ready),
            .in_tag(lane ? enq1_tag : enq0_tag),
            .out_valid(lane ? vrd1_valid : vrd0_valid),
            .out_ready(lane ? vrd1_ready : vrd0_ready),
            .out_tag(lane ? vrd1_tag : vrd0_tag),
            .ready_due(ready_due),
            .init_seen(init_seen),
            .stage_valid({
              u_top.u_commit.u_adm.adm_vrd_valid_s3[lane],
              u_top.u_commit.u_adm.u_operands.enq_valid_s2[lane],
              u_top.u_commit.u_adm.u_operands.enq_valid_s1[lane],
              u_top.u_lanes.g_enq[lane].u_lane.valid_s0
            }),
            .stage_tag({
              u_top.u_commit.u_adm.enq_tag_s3[TAG_W*lane+:TAG_W],
              u_top.u_commit.u_adm.u_operands.enq_tag_s2[TAG_W*lane+:TAG_W],
              u_top.u_commit.u_adm.u_operands.enq_tag_s1[TAG_W*lane+:TAG_W],
              u_top.u_lanes.g_enq[lane].u_lane.data_s0[TAG_W-1:0]
            }),
            .head_valid(u_top.u_lanes.g_enq[lane].u_lane.u_fifo.head_valid),
            .head_tag(u_top.u_lanes.g_enq[lane].u_lane.u_fifo.head_data[VRD_W-1-:TAG_W]),
            .store_tag(store_tag),
            .rd_ptr(u_top.u_lanes.g_enq[lane].u_lane.u_fifo.rd_ptr),
            .wr_ptr(u_top.u_lanes.g_enq[lane].u_lane.u_fifo.wr_ptr),
            .store_count(u_top.u_lanes.g_enq[lane].u_lane.u_fifo.store_count),
            .credits_used(u_top.u_lanes.g_enq[lane].u_lane.u_credit.used)
        );
      end
    end

    for (lane = 0; lane < 2; lane = lane + 1) begin : g_rel
      wire [7*TAG_W-1:0] store_tag;

      for (slot = 0; slot < 7; slot = slot + 1) begin : g_slot
        assign store_tag[TAG_W*slot+:TAG_W] =
            u_top.u_lanes.g_rel[lane].u_lane.u_fifo.store_flat[RSP_W*slot+RSP_W-1-:TAG_W];
      end

      if (CHECKED[2+lane]) begin : g_check
        bv_lane_formal #(
            .TAG_W      (TAG_W),
            .LATENCY    (6),
            .READY_ONLY (READY_ONLY),
            .STORE_DEPTH(7),
            .PTR_W      (3),
            .COUNT_W    (3),
            .CREDIT_W   (4)
        ) u_lane (
            .clk(clk_core),
            .rst_n(rst_core_n),
            .pick(watch_pick[2+lane]),
            .in_valid(lane ? rel1_valid : rel0_valid),
            .in_ready(lane ? rel1_ready : rel0_ready),
            .in_tag(lane ? rel1_tag : rel0_tag),
            .out_valid(lane ? rsp1_valid : rsp0_valid),
            .out_ready(lane ? rsp1_ready : rsp0_ready),
            .out_tag(lane ? rsp1_tag : rsp0_tag),
            .ready_due(ready_due),
            .init_seen(init_seen),
            .stage_valid({
              u_top.u_ecn.g_lane[lane].valid_s5,
              u_top.u_ecn.g_lane[lane].valid_s4,
              u_top.u_commit.u_adm.adm_rel_valid_s3[lane],
              u_top.u_commit.u_adm.u_operands.rel_valid_s2[lane],
              u_top.u_commit.u_adm.u_operands.rel_valid_s1[lane],
              u_top.u_lanes.g_rel[lane].u_lane.valid_s0
            }),
            .stage_tag({
              u_top.u_ecn.g_lane[lane].tag_s5,
              u_top.u_ecn.g_lane[lane].tag_s4,
              u_top.u_commit.u_adm.rel_tag_s3[TAG_W*lane+:TAG_W],
              u_top.u_commit.u_adm.u_operands.rel_tag_s2[TAG_W*lane+:TAG_W],
              u_top.u_commit.u_adm.u_operands.rel_tag_s1[TAG_W*lane+:TAG_W],
              u_top.u_lanes.g_rel[lane].u_lane.data_s0[TAG_W-1:0]
            }),
            .head_valid(u_top.u_lanes.g_rel[lane].u_lane.u_fifo.head_valid),
            .head_tag(u_top.u_lanes.g_rel[lane].u_lane.u_fifo.head_data[RSP_W-1-:TAG_W]),
            .store_tag(store_tag),
            .rd_ptr(u_top.u_lanes.g_rel[lane].u_lane.u_fifo.rd_ptr),
            .wr_ptr(u_top.u_lanes.g_rel[lane].u_lane.u_fifo.wr_ptr),
            .store_count(u_top.u_lanes.g_rel[lane].u_lane.u_fifo.store_count),
            .credits_used(u_top.u_lanes.g_rel[lane].u_lane.u_credit.used)
        );
      end
    end
  endgenerate

endmodule
