module bv_formal_lane_props (
    clk,
    rst_n,
    in_valid,
    in_ready,
    in_tag,
    out_valid,
    out_ready,
    out_tag,
    init_done
);

  parameter TAG_W = 16;
  parameter LATENCY = 4;
  parameter READY_AFTER = 24;

  // every request in flight is kept, up to the window of the formal harness
  localparam SEQ_W = 5;
  localparam WINDOW = 1 << SEQ_W;
  localparam [SEQ_W-1:0] IN_FLIGHT_MAX = WINDOW - 2;
  localparam TIME_W = 32;

  input clk;
  input rst_n;
  input in_valid;
  input in_ready;
  input [TAG_W-1:0] in_tag;
  input out_valid;
  input out_ready;
  input [TAG_W-1:0] out_tag;
  input init_done;

  // flops start random in simulation, so nothing is checked before a reset has been seen
  reg reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  wire checking = rst_n && reset_seen;
  wire accept = in_valid && in_ready;
  wire take = out_valid && out_ready;

  // requests in acceptance order with the cycle each was accepted in
  reg [TAG_W-1:0] tags[0:WINDOW-1];
  reg [TIME_W-1:0] stamps[0:WINDOW-1];
  reg [SEQ_W-1:0] accepted;
  reg [SEQ_W-1:0] taken;
  reg [TIME_W-1:0] now;
  reg out_always_ready;
  reg [TIME_W-1:0] up_cycles;
  reg init_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted <= {SEQ_W{1'b0}};
      taken <= {SEQ_W{1'b0}};
      now <= {TIME_W{1'b0}};
      out_always_ready <= 1'b1;
      up_cycles <= {TIME_W{1'b0}};
      init_seen <= 1'b0;
    end else begin
      init_seen <= init_done;
      if (accept) begin
        tags[accepted] <= in_tag;
        stamps[accepted] <= now + 1'b1;
        accepted <= accepted + 1'b1;
      end
      if (take) begin
        taken <= taken + 1'b1;
      end
      now <= now + 1'b1;
      out_always_ready <= out_always_ready && out_ready;
      if (up_cycles != READY_AFTER) begin
        up_cycles <= up_cycles + 1'b1;
      end
    end
  end

  wire [SEQ_W-1:0] outstanding = accepted - taken;
  wire head_live = outstanding != {SEQ_W{1'b0}};
  wire [TIME_W-1:0] head_age = now - stamps[taken];
  wire head_due = head_age >= LATENCY;

  // no answer without a request, and the requests in flight within the window
  a_answer_has_request :
  assert property (@(posedge clk) disable iff (!checking) out_valid |-> head_live);

  a_in_flight_window :
  assert property (@(posedge clk) disable iff (!checking) outstanding <= IN_FLIGHT_MAX);

  // the oldest request answers in its turn, not before its latency and not after it
  a_answer_not_early :
  assert property (@(posedge clk) disable iff (!checking) head_live && !head_due |-> !out_valid);

  a_answer_on_time :
  assert property (@(posedge clk) disable iff (!checking)
      head_live && head_due |-> out_valid && out_tag == tags[taken]);

  // ready after reset while the output takes every answer
  a_ready_after_reset :
  assert property (@(posedge clk) disable iff (!checking)
      out_always_ready && up_cycles == READY_AFTER |-> in_ready);

  a_ready_held :
  assert property (@(posedge clk) disable iff (!checking) out_always_ready && init_seen |-> in_ready);

endmodule

bind bv_top bv_formal_lane_props #(
    .TAG_W      (TAG_W),
    .LATENCY    (4),
    .READY_AFTER(NUM_STAT + 8)
) u_formal_enq0_props (
    .clk      (clk_core),
    .rst_n    (rst_core_n),
    .in_valid (enq0_valid),
    .in_ready (enq0_ready),
    .in_tag   (enq0_tag),
    .out_valid(vrd0_valid),
    .out_ready(vrd0_ready),
    .out_tag  (vrd0_tag),
    .init_done(stat_init_done)
);

bind bv_top bv_formal_lane_props #(
    .TAG_W      (TAG_W),
    .LATENCY    (4),
    .READY_AFTER(NUM_STAT + 8)
) u_formal_enq1_props (
    .clk      (clk_core),
    .rst_n    (rst_core_n),
    .in_valid (enq1_valid),
    .in_ready (enq1_ready),
    .in_tag   (enq1_tag),
    .out_valid(vrd1_valid),
    .out_ready(vrd1_ready),
    .out_tag  (vrd1_tag),
    .init_done(stat_init_done)
);

bind bv_top bv_formal_lane_props #(
    .TAG_W      (TAG_W),
    .LATENCY    (6),
    .READY_AFTER(NUM_STAT + 8)
) u_formal_rel0_props (
    .clk      (clk_core),
    .rst_n    (rst_core_n),
    .in_valid (rel0_valid),
    .in_ready (rel0_ready),
    .in_tag   (rel0_tag),
    .out_valid(rsp0_valid),
    .out_ready(rsp0_ready),
    .out_tag  (rsp0_tag),
    .init_done(stat_init_done)
);

bind bv_top bv_formal_lane_props #(
    .TAG_W      (TAG_W),
    .LATENCY    (6),
    .READY_AFTER(NUM_STAT + 8)
) u_formal_rel1_props (
    .clk      (clk_core),
    .rst_n    (rst_core_n),
    .in_valid (rel1_valid),
    .in_ready (rel1_ready),
    .in_tag   (rel1_tag),
    .out_valid(rsp1_valid),
    .out_ready(rsp1_ready),
    .out_tag  (rsp1_tag),
    .init_done(stat_init_done)
);
