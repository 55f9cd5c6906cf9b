module bv_gate_formal (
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
    irq,
    enq0_ready,
    enq1_ready,
    vrd0_valid,
    vrd0_tag,
    vrd0_admit,
    vrd0_reason,
    vrd1_valid,
    vrd1_tag,
    vrd1_admit,
    vrd1_reason,
    rel0_ready,
    rel1_ready,
    rsp0_valid,
    rsp0_tag,
    rsp0_mark,
    rsp0_error,
    rsp1_valid,
    rsp1_tag,
    rsp1_mark,
    rsp1_error,
    pfc_valid,
    pfc_class_en,
    pfc_quanta,
    prdata,
    pready,
    pslverr
);

  localparam NUM_PORTS = 2;
  localparam NUM_PRIOS = 2;
  localparam NUM_CELLS = 32;

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_widths.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam STRB_W = APB_DATA_W / 8;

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

  // outputs are ports, so every register that reaches one is kept until the
  // gate checks are built
  output wire irq;
  output wire enq0_ready;
  output wire enq1_ready;
  output wire vrd0_valid;
  output wire [TAG_W-1:0] vrd0_tag;
  output wire vrd0_admit;
  output wire [REASON_W-1:0] vrd0_reason;
  output wire vrd1_valid;
  output wire [TAG_W-1:0] vrd1_tag;
  output wire vrd1_admit;
  output wire [REASON_W-1:0] vrd1_reason;
  output wire rel0_ready;
  output wire rel1_ready;
  output wire rsp0_valid;
  output wire [TAG_W-1:0] rsp0_tag;
  output wire rsp0_mark;
  output wire [RERR_W-1:0] rsp0_error;
  output wire rsp1_valid;
  output wire [TAG_W-1:0] rsp1_tag;
  output wire rsp1_mark;
  output wire [RERR_W-1:0] rsp1_error;
  output wire [NUM_PORTS-1:0] pfc_valid;
  output wire [NUM_PORTS*PFC_CLASSES-1:0] pfc_class_en;
  output wire [NUM_PORTS*PFC_CLASSES*QUANTA_W-1:0] pfc_quanta;
  output wire [APB_DATA_W-1:0] prdata;
  output wire pready;
  output wire pslverr;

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

  // reset in the first cycle, free afterwards
  reg started = 1'b0;

  always @(posedge clk_core) begin
    started <= 1'b1;
  end

  always @(*) begin
    if (!started) begin
      assume (!rst_core_n);
    end
  end

  // Helper invariants. A gate enable formed in bv_pwr reads its own copies
  // of state held elsewhere, or registers that agree with the load
  // condition only on reachable states, so the gate checks alone are not
  // inductive.
  localparam NUM_LANES = 2;

  genvar lane;
  generate
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_helper
      // release lanes at s4 and s5, bv_pwr against bv_ecn
      always @(*) begin
        assert (u_top.u_pwr.rel_valid_s4[lane] == u_top.u_ecn.g_lane[lane].valid_s4);
        assert (u_top.u_pwr.rel_valid_s5[lane] == u_top.u_ecn.g_lane[lane].valid_s5);
        assert (!u_top.u_ecn.g_lane[lane].compare_s4 || u_top.u_pwr.rel_compare_s4[lane]);
        assert (!u_top.u_ecn.g_lane[lane].compare_s5 || u_top.u_pwr.rel_compare_s5[lane]);
        assert (!u_top.u_pwr.rel_compare_s4[lane] || u_top.u_pwr.rel_valid_s4[lane]);
        assert (!u_top.u_pwr.rel_compare_s5[lane] || u_top.u_pwr.rel_valid_s5[lane]);
      end

      // s3 flags of the enqueue and release lanes
      always @(*) begin
        assert (!u_top.u_commit.u_adm.adm_enq_eff_s3[lane] ||
                u_top.u_commit.u_adm.adm_vrd_valid_s3[lane]);
        assert (!u_top.u_commit.u_adm.adm_rel_eff_s3[lane] ||
                u_top.u_commit.u_adm.adm_rel_valid_s3[lane]);
        assert (!u_top.u_commit.u_adm.adm_drop_valid_s3[lane] ||
                u_top.u_commit.u_adm.adm_vrd_valid_s3[lane]);
        assert (!u_top.u_commit.u_adm.adm_hovf_valid_s3[lane] ||
                u_top.u_commit.u_adm.adm_vrd_valid_s3[lane]);
      end

      // a valid lane names a group and a queue of its own ports
      always @(*) begin
        if (u_top.u_commit.u_adm.u_operands.enq_valid_s1[lane]) begin
          assert (u_top.u_commit.u_adm.u_operands.g_enq1[lane].grp_s1 / NUM_PRIOS ==
                  u_top.u_commit.u_adm.u_operands.g_enq1[lane].in_pidx_s1);
          assert (u_top.u_commit.u_adm.u_operands.g_enq1[lane].que_s1 / NUM_PRIOS ==
                  u_top.u_commit.u_adm.u_operands.g_enq1[lane].out_pidx_s1);
        end
        if (u_top.u_commit.u_adm.u_operands.rel_valid_s1[lane]) begin
          assert (u_top.u_commit.u_adm.u_operands.g_rel1[lane].grp_s1 / NUM_PRIOS ==
                  u_top.u_commit.u_adm.u_operands.g_rel1[lane].in_pidx_s1);
          assert (u_top.u_commit.u_adm.u_operands.g_rel1[lane].que_s1 / NUM_PRIOS ==
                  u_top.u_commit.u_adm.u_operands.g_rel1[lane].out_pidx_s1);
        end
        if (u_top.u_commit.u_adm.u_operands.enq_valid_s2[lane]) begin
          assert (u_top.u_commit.u_adm.u_operands.g_enq2[lane].grp_s2 / NUM_PRIOS ==
                  u_top.u_commit.u_adm.u_operands.g_enq2[lane].in_pidx_s2);
          assert (u_top.u_commit.u_adm.u_operands.g_enq2[lane].que_s2 / NUM_PRIOS ==
                  u_top.u_commit.u_adm.u_operands.g_enq2[lane].out_pidx_s2);
        end
        if (u_top.u_commit.u_adm.u_operands.rel_valid_s2[lane]) begin
          assert (u_top.u_commit.u_adm.u_operands.g_rel2[lane].grp_s2 / NUM_PRIOS ==
                  u_top.u_commit.u_adm.u_operands.g_rel2[lane].in_pidx_s2);
          assert (u_top.u_commit.u_adm.u_operands.g_rel2[lane].que_s2 / NUM_PRIOS ==
                  u_top.u_commit.u_adm.u_operands.g_rel2[lane].out_pidx_s2);
        end
        if (u_top.u_commit.u_adm.adm_vrd_valid_s3[lane]) begin
          assert (u_top.u_commit.u_adm.g_enq3[lane].grp_s3 / NUM_PRIOS ==
                  u_top.u_commit.u_adm.g_enq3[lane].in_pidx_s3);
          assert (u_top.u_commit.u_adm.g_enq3[lane].que_s3 / NUM_PRIOS ==
                  u_top.u_commit.u_adm.g_enq3[lane].out_pidx_s3);
        end
        if (u_top.u_commit.u_adm.adm_rel_valid_s3[lane]) begin
          assert (u_top.u_commit.u_adm.g_rel3[lane].grp_s3 / NUM_PRIOS ==
                  u_top.u_commit.u_adm.g_rel3[lane].in_pidx_s3);
          assert (u_top.u_commit.u_adm.g_rel3[lane].que_s3 / NUM_PRIOS ==
                  u_top.u_commit.u_adm.g_rel3[lane].out_pidx_s3);
        end
      end
    end
  endgenerate

  // commit delay, bv_pwr against bv_ecn
  always @(*) begin
    assert (u_top.u_pwr.commit_q1 == u_top.u_ecn.commit_q1);
    assert (u_top.u_pwr.commit_q2 == u_top.u_ecn.commit_q2);
  end

  // a statistics read is a read of no global register
  always @(*) begin
    if (u_top.u_csr.apb_state == u_top.u_csr.APB_STAT) begin
      assert (!u_top.u_csr.acc_write);
      assert (!u_top.u_csr.acc_err);
      assert (!u_top.u_csr.acc_global);
    end
  end

endmodule
