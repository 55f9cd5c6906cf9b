module bv_top_checker (
    clk,
    rst_n,
    stat_init_done,
    enq_valid,
    enq_ready,
    enq_tag,
    vrd_valid,
    vrd_ready,
    vrd_tag,
    vrd_payload,
    rel_valid,
    rel_ready,
    rel_tag,
    rsp_valid,
    rsp_ready,
    rsp_tag,
    rsp_payload,
    pfc_valid,
    pfc_ready,
    psel,
    penable,
    pready,
    pslverr,
    adm_vrd_valid_s3,
    adm_vrd_tag_s3,
    ecn_rsp_valid_s5,
    ecn_rsp_tag_s5
);

  parameter NUM_PORTS = 4;
  parameter NUM_PRIOS = 8;
  parameter NUM_CELLS = 16384;

  // shared include, most of its constants belong to other units
  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_widths.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NUM_LANES = 2;
  localparam VRD_W = TAG_W + 1 + REASON_W;
  localparam RSP_W = TAG_W + 1 + RERR_W;
  localparam VRD_LATENCY = 4;
  localparam RSP_LATENCY = 6;
  localparam APB_MAX_CYCLES = 8;

  input clk;
  input rst_n;
  input stat_init_done;
  input [NUM_LANES-1:0] enq_valid;
  input [NUM_LANES-1:0] enq_ready;
  input [NUM_LANES*TAG_W-1:0] enq_tag;
  input [NUM_LANES-1:0] vrd_valid;
  input [NUM_LANES-1:0] vrd_ready;
  input [NUM_LANES*TAG_W-1:0] vrd_tag;
  input [NUM_LANES*VRD_W-1:0] vrd_payload;
  input [NUM_LANES-1:0] rel_valid;
  input [NUM_LANES-1:0] rel_ready;
  input [NUM_LANES*TAG_W-1:0] rel_tag;
  input [NUM_LANES-1:0] rsp_valid;
  input [NUM_LANES-1:0] rsp_ready;
  input [NUM_LANES*TAG_W-1:0] rsp_tag;
  input [NUM_LANES*RSP_W-1:0] rsp_payload;
  input [NUM_PORTS-1:0] pfc_valid;
  input [NUM_PORTS-1:0] pfc_ready;
  input psel;
  input penable;
  input pready;
  input pslverr;
  input [NUM_LANES-1:0] adm_vrd_valid_s3;
  input [NUM_LANES*TAG_W-1:0] adm_vrd_tag_s3;
  input [NUM_LANES-1:0] ecn_rsp_valid_s5;
  input [NUM_LANES*TAG_W-1:0] ecn_rsp_tag_s5;

  // flops start random in simulation and take reset only at the first edge that sees it, so nothing
  // is checked before reset has been applied once
  reg reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // outputs are known only after an edge has passed with reset asserted
  reg reset_applied;

  initial reset_applied = 1'b0;

  always @(posedge clk) begin
    if (reset_seen && !rst_n) begin
      reset_applied <= 1'b1;
    end
  end

  wire checking;

  assign checking = rst_n && reset_seen;

  wire [NUM_LANES-1:0] enq_accept;
  wire [NUM_LANES-1:0] rel_accept;

  assign enq_accept = enq_valid & enq_ready;
  assign rel_accept = rel_valid & rel_ready;

  // history is kept in plain registers rather than $past, because $past of a net declared inside
  // a generate loop returned another lane's value in simulation
  reg [VRD_LATENCY*NUM_LANES-1:0] enq_accept_line;
  reg [VRD_LATENCY*NUM_LANES*TAG_W-1:0] enq_tag_line;
  reg [RSP_LATENCY*NUM_LANES-1:0] rel_accept_line;
  reg [RSP_LATENCY*NUM_LANES*TAG_W-1:0] rel_tag_line;
  reg [NUM_LANES-1:0] vrd_stalled;
  reg [NUM_LANES-1:0] rsp_stalled;
  reg [NUM_LANES*VRD_W-1:0] vrd_payload_prev;
  reg [NUM_LANES*RSP_W-1:0] rsp_payload_prev;
  reg [NUM_LANES-1:0] enq_unblocked;
  reg [NUM_LANES-1:0] rel_unblocked;
  reg [NUM_PORTS-1:0] pfc_stalled;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enq_accept_line <= '0;
      enq_tag_line <= '0;
      rel_accept_line <= '0;
      rel_tag_line <= '0;
      vrd_stalled <= '0;
      rsp_stalled <= '0;
      vrd_payload_prev <= '0;
      rsp_payload_prev <= '0;
      enq_unblocked <= '0;
      rel_unblocked <= '0;
      pfc_stalled <= '0;
    end else begin
      enq_accept_line <= {enq_accept_line[(VRD_LATENCY-1)*NUM_LANES-1:0], enq_accept};
      enq_tag_line <= {enq_tag_line[(VRD_LATENCY-1)*NUM_LANES*TAG_W-1:0], enq_tag};
      rel_accept_line <= {rel_accept_line[(RSP_LATENCY-1)*NUM_LANES-1:0], rel_accept};
      rel_tag_line <= {rel_tag_line[(RSP_LATENCY-1)*NUM_LANES*TAG_W-1:0], rel_tag};
      vrd_stalled <= vrd_valid & ~vrd_ready;
      rsp_stalled <= rsp_valid & ~rsp_ready;
      vrd_payload_prev <= vrd_payload;
      rsp_payload_prev <= rsp_payload;
      enq_unblocked <= enq_ready & (~vrd_valid | vrd_ready);
      rel_unblocked <= rel_ready & (~rsp_valid | rsp_ready);
      pfc_stalled <= pfc_valid & ~pfc_ready;
    end
  end

  // accepts as they were the given number of edges ago
  wire [NUM_LANES-1:0] enq_accept_old;
  wire [NUM_LANES*TAG_W-1:0] enq_tag_old;
  wire [NUM_LANES-1:0] rel_accept_old;
  wire [NUM_LANES*TAG_W-1:0] rel_tag_old;

  assign enq_accept_old = enq_accept_line[(VRD_LATENCY-1)*NUM_LANES+:NUM_LANES];
  assign enq_tag_old = enq_tag_line[(VRD_LATENCY-1)*NUM_LANES*TAG_W+:NUM_LANES*TAG_W];
  assign rel_accept_old = rel_accept_line[(RSP_LATENCY-1)*NUM_LANES+:NUM_LANES];
  assign rel_tag_old = rel_tag_line[(RSP_LATENCY-1)*NUM_LANES*TAG_W+:NUM_LANES*TAG_W];

  // fixed distance from accept to the output fifo write
  a_vrd_write :
  assert property (@(posedge clk) disable iff (!checking) adm_vrd_valid_s3 == enq_accept_old)
  else $error("bv_top: verdict write not %0d edges after its accept", VRD_LATENCY);

  a_rsp_write :
  assert property (@(posedge clk) disable iff (!checking) ecn_rsp_valid_s5 == rel_accept_old)
  else $error("bv_top: response write not %0d edges after its accept", RSP_LATENCY);

  // quiet through reset and the statistics sweep
  a_quiet_before_init :
  assert property (@(posedge clk) reset_applied && (!rst_n || !stat_init_done) |->
      (enq_ready == '0) && (rel_ready == '0) && (vrd_valid == '0) && (rsp_valid == '0)
      && (pfc_valid == '0) && !pready)
  else $error("bv_top: ready or valid before the statistics sweep ended");

  a_pslverr_with_pready :
  assert property (@(posedge clk) disable iff (!reset_seen) pslverr |-> pready)
  else $error("bv_top: pslverr without pready");

  // every access ends within the bound once the engine is ready
  reg [3:0] apb_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_wait <= 4'd0;
    end else if (psel && stat_init_done && !(penable && pready)) begin
      apb_wait <= (apb_wait == 4'hF) ? apb_wait : apb_wait + 4'd1;
    end else begin
      apb_wait <= 4'd0;
    end
  end

  a_apb_bound :
  assert property (@(posedge clk) disable iff (!checking) apb_wait < APB_MAX_CYCLES)
  else $error("bv_top: apb access longer than %0d cycles", APB_MAX_CYCLES);

  genvar lane;
  generate
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_lane
      wire [TAG_W-1:0] enq_tag_lane;
      wire [TAG_W-1:0] rel_tag_lane;
      wire [TAG_W-1:0] vrd_tag_lane;
      wire [TAG_W-1:0] rsp_tag_lane;

      assign enq_tag_lane = enq_tag[lane*TAG_W+:TAG_W];
      assign rel_tag_lane = rel_tag[lane*TAG_W+:TAG_W];
      assign vrd_tag_lane = vrd_tag[lane*TAG_W+:TAG_W];
      assign rsp_tag_lane = rsp_tag[lane*TAG_W+:TAG_W];

      // outputs hold while stalled
      a_vrd_hold :
      assert property (@(posedge clk) disable iff (!checking) vrd_stalled[lane] |-> vrd_valid[lane]
          && (vrd_payload[lane*VRD_W+:VRD_W] == vrd_payload_prev[lane*VRD_W+:VRD_W]))
      else $error("bv_top: verdict lane %0d changed while stalled", lane);

      a_rsp_hold :
      assert property (@(posedge clk) disable iff (!checking) rsp_stalled[lane] |-> rsp_valid[lane]
          && (rsp_payload[lane*RSP_W+:RSP_W] == rsp_payload_prev[lane*RSP_W+:RSP_W]))
      else $error("bv_top: response lane %0d changed while stalled", lane);

      // the write carries the accepted tag
      a_vrd_tag :
      assert property (@(posedge clk) disable iff (!checking) adm_vrd_valid_s3[lane] |->
          adm_vrd_tag_s3[lane*TAG_W+:TAG_W] == enq_tag_old[lane*TAG_W+:TAG_W])
      else $error("bv_top: verdict lane %0d carries the wrong tag", lane);

      a_rsp_tag :
      assert property (@(posedge clk) disable iff (!checking) ecn_rsp_valid_s5[lane] |->
          ecn_rsp_tag_s5[lane*TAG_W+:TAG_W] == rel_tag_old[lane*TAG_W+:TAG_W])
      else $error("bv_top: response lane %0d carries the wrong tag", lane);

      // request ready falls only under output backpressure
      a_enq_ready_kept :
      assert property (@(posedge clk) disable iff (!checking)
          enq_unblocked[lane] |-> enq_ready[lane])
      else $error("bv_top: enqueue lane %0d ready fell without backpressure", lane);

      a_rel_ready_kept :
      assert property (@(posedge clk) disable iff (!checking)
          rel_unblocked[lane] |-> rel_ready[lane])
      else $error("bv_top: release lane %0d ready fell without backpressure", lane);

      // one output per accepted request, in request order
      logic [TAG_W-1:0] vrd_expected[$];
      logic [TAG_W-1:0] rsp_expected[$];

      always @(posedge clk) begin
        if (!checking) begin
          vrd_expected.delete();
          rsp_expected.delete();
        end else begin
          if (vrd_valid[lane] && vrd_ready[lane]) begin
            a_vrd_in_order :
            assert ((vrd_expected.size() > 0) && (vrd_expected[0] == vrd_tag_lane))
            else
              $error(
                  "bv_top: verdict lane %0d tag %h out of order or unrequested", lane, vrd_tag_lane
              );
            if (vrd_expected.size() > 0) begin
              void'(vrd_expected.pop_front());
            end
          end
          if (enq_accept[lane]) begin
            vrd_expected.push_back(enq_tag_lane);
          end

          if (rsp_valid[lane] && rsp_ready[lane]) begin
            a_rsp_in_order :
            assert ((rsp_expected.size() > 0) && (rsp_expected[0] == rsp_tag_lane))
            else
              $error(
                  "bv_top: response lane %0d tag %h out of order or unrequested", lane, rsp_tag_lane
              );
            if (rsp_expected.size() > 0) begin
              void'(rsp_expected.pop_front());
            end
          end
          if (rel_accept[lane]) begin
            rsp_expected.push_back(rel_tag_lane);
          end
        end
      end
    end
  endgenerate

  genvar port;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
      // the payload is live, only valid has to wait for the take
      a_pfc_valid_hold :
      assert property (@(posedge clk) disable iff (!checking) pfc_stalled[port] |-> pfc_valid[port])
      else $error("bv_top: pfc port %0d dropped valid before the take", port);
    end
  endgenerate

endmodule

bind bv_top bv_top_checker #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_PRIOS(NUM_PRIOS),
    .NUM_CELLS(NUM_CELLS)
) u_bv_top_checker (
    .clk(clk_core),
    .rst_n(rst_n),
    .stat_init_done(stat_init_done),
    .enq_valid(enq_valid),
    .enq_ready(lanes_enq_ready),
    .enq_tag(enq_tag),
    .vrd_valid(lanes_vrd_valid),
    .vrd_ready(vrd_ready),
    .vrd_tag({vrd1_tag, vrd0_tag}),
    .vrd_payload(lanes_vrd_data),
    .rel_valid(rel_valid),
    .rel_ready(lanes_rel_ready),
    .rel_tag(rel_tag),
    .rsp_valid(lanes_rsp_valid),
    .rsp_ready(rsp_ready),
    .rsp_tag({rsp1_tag, rsp0_tag}),
    .rsp_payload(lanes_rsp_data),
    .pfc_valid(pfc_valid),
    .pfc_ready(pfc_ready),
    .psel(psel),
    .penable(penable),
    .pready(pready),
    .pslverr(pslverr),
    .adm_vrd_valid_s3(adm_vrd_valid_s3),
    .adm_vrd_tag_s3(adm_vrd_tag_s3),
    .ecn_rsp_valid_s5(ecn_rsp_valid_s5),
    .ecn_rsp_tag_s5(ecn_rsp_tag_s5)
);
