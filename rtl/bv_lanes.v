module bv_lanes #(
    parameter NUM_PORTS = 4,
    parameter NUM_PRIOS = 8,
    parameter NUM_CELLS = 16384
) (
    clk,
    rst_n,
    top_enq_valid,
    top_enq_in_port,
    top_enq_prio,
    top_enq_out_port,
    top_enq_queue,
    top_enq_len,
    top_enq_tag,
    top_rel_valid,
    top_rel_in_port,
    top_rel_prio,
    top_rel_out_port,
    top_rel_queue,
    top_rel_len,
    top_rel_ect,
    top_rel_tag,
    top_vrd_ready,
    top_rsp_ready,
    adm_vrd_valid_s3,
    adm_vrd_admit_s3,
    adm_vrd_reason_s3,
    adm_vrd_tag_s3,
    ecn_rsp_valid_s5,
    ecn_rsp_mark_s5,
    ecn_rsp_error_s5,
    ecn_rsp_tag_s5,
    stat_init_done,
    pwr_force,
    pwr_enq_s0_en,
    pwr_rel_s0_en,
    pwr_enq_credit_en,
    pwr_rel_credit_en,
    lanes_enq_ready,
    lanes_rel_ready,
    lanes_enq_accept,
    lanes_rel_accept,
    lanes_enq_valid_s0,
    lanes_enq_in_port_s0,
    lanes_enq_prio_s0,
    lanes_enq_out_port_s0,
    lanes_enq_queue_s0,
    lanes_enq_len_s0,
    lanes_enq_tag_s0,
    lanes_rel_valid_s0,
    lanes_rel_in_port_s0,
    lanes_rel_prio_s0,
    lanes_rel_out_port_s0,
    lanes_rel_queue_s0,
    lanes_rel_len_s0,
    lanes_rel_ect_s0,
    lanes_rel_tag_s0,
    lanes_vrd_valid,
    lanes_vrd_data,
    lanes_vrd_taken,
    lanes_rsp_valid,
    lanes_rsp_data,
    lanes_rsp_taken
);

  `include "bv_defs.vh"
  `include "bv_widths.vh"

  localparam NUM_LANES = 2;

  // edges from accept to the output fifo write
  localparam VRD_LATENCY = 4;
  localparam RSP_LATENCY = 6;

  // pipeline, head entry and one spare credit keep a lane ready at full rate
  localparam VRD_FIFO_DEPTH = VRD_LATENCY + 2;
  localparam RSP_FIFO_DEPTH = RSP_LATENCY + 2;

  // request and output words, tag in the low bits of a request and the high bits of an output
  localparam ENQ_W = 2 * PORT_W + 2 * PRIO_W + LEN_W + TAG_W;
  localparam REL_W = 2 * PORT_W + 2 * PRIO_W + LEN_W + 1 + TAG_W;
  localparam VRD_W = TAG_W + 1 + REASON_W;
  localparam RSP_W = TAG_W + 1 + RERR_W;

  input clk;
  input rst_n;
  input [NUM_LANES-1:0] top_enq_valid;
  input [NUM_LANES*PORT_W-1:0] top_enq_in_port;
  input [NUM_LANES*PRIO_W-1:0] top_enq_prio;
  input [NUM_LANES*PORT_W-1:0] top_enq_out_port;
  input [NUM_LANES*PRIO_W-1:0] top_enq_queue;
  input [NUM_LANES*LEN_W-1:0] top_enq_len;
  input [NUM_LANES*TAG_W-1:0] top_enq_tag;
  input [NUM_LANES-1:0] top_rel_valid;
  input [NUM_LANES*PORT_W-1:0] top_rel_in_port;
  input [NUM_LANES*PRIO_W-1:0] top_rel_prio;
  input [NUM_LANES*PORT_W-1:0] top_rel_out_port;
  input [NUM_LANES*PRIO_W-1:0] top_rel_queue;
  input [NUM_LANES*LEN_W-1:0] top_rel_len;
  input [NUM_LANES-1:0] top_rel_ect;
  input [NUM_LANES*TAG_W-1:0] top_rel_tag;
  input [NUM_LANES-1:0] top_vrd_ready;
  input [NUM_LANES-1:0] top_rsp_ready;
  input [NUM_LANES-1:0] adm_vrd_valid_s3;
  input [NUM_LANES-1:0] adm_vrd_admit_s3;
  input [NUM_LANES*REASON_W-1:0] adm_vrd_reason_s3;
  input [NUM_LANES*TAG_W-1:0] adm_vrd_tag_s3;
  input [NUM_LANES-1:0] ecn_rsp_valid_s5;
  input [NUM_LANES-1:0] ecn_rsp_mark_s5;
  input [NUM_LANES*RERR_W-1:0] ecn_rsp_error_s5;
  input [NUM_LANES*TAG_W-1:0] ecn_rsp_tag_s5;
  input stat_init_done;
  input pwr_force;
  input [NUM_LANES-1:0] pwr_enq_s0_en;
  input [NUM_LANES-1:0] pwr_rel_s0_en;
  input [NUM_LANES-1:0] pwr_enq_credit_en;
  input [NUM_LANES-1:0] pwr_rel_credit_en;
  output [NUM_LANES-1:0] lanes_enq_ready;
  output [NUM_LANES-1:0] lanes_rel_ready;
  output [NUM_LANES-1:0] lanes_enq_accept;
  output [NUM_LANES-1:0] lanes_rel_accept;
  output [NUM_LANES-1:0] lanes_enq_valid_s0;
  output [NUM_LANES*PORT_W-1:0] lanes_enq_in_port_s0;
  output [NUM_LANES*PRIO_W-1:0] lanes_enq_prio_s0;
  output [NUM_LANES*PORT_W-1:0] lanes_enq_out_port_s0;
  output [NUM_LANES*PRIO_W-1:0] lanes_enq_queue_s0;
  output [NUM_LANES*LEN_W-1:0] lanes_enq_len_s0;
  output [NUM_LANES*TAG_W-1:0] lanes_enq_tag_s0;
  output [NUM_LANES-1:0] lanes_rel_valid_s0;
  output [NUM_LANES*PORT_W-1:0] lanes_rel_in_port_s0;
  output [NUM_LANES*PRIO_W-1:0] lanes_rel_prio_s0;
  output [NUM_LANES*PORT_W-1:0] lanes_rel_out_port_s0;
  output [NUM_LANES*PRIO_W-1:0] lanes_rel_queue_s0;
  output [NUM_LANES*LEN_W-1:0] lanes_rel_len_s0;
  output [NUM_LANES-1:0] lanes_rel_ect_s0;
  output [NUM_LANES*TAG_W-1:0] lanes_rel_tag_s0;
  output [NUM_LANES-1:0] lanes_vrd_valid;
  output [NUM_LANES*VRD_W-1:0] lanes_vrd_data;
  output [NUM_LANES-1:0] lanes_vrd_taken;
  output [NUM_LANES-1:0] lanes_rsp_valid;
  output [NUM_LANES*RSP_W-1:0] lanes_rsp_data;
  output [NUM_LANES-1:0] lanes_rsp_taken;

  genvar lane;
  generate
    // enqueue lanes
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_enq
      wire [ENQ_W-1:0] request;
      wire [ENQ_W-1:0] request_s0;

      assign request = {
        top_enq_in_port[lane*PORT_W+:PORT_W],
        top_enq_prio[lane*PRIO_W+:PRIO_W],
        top_enq_out_port[lane*PORT_W+:PORT_W],
        top_enq_queue[lane*PRIO_W+:PRIO_W],
        top_enq_len[lane*LEN_W+:LEN_W],
        top_enq_tag[lane*TAG_W+:TAG_W]
      };

      bv_lane #(
          .REQ_W(ENQ_W),
          .OUT_W(VRD_W),
          .DEPTH(VRD_FIFO_DEPTH)
      ) u_lane (
          .clk(clk),
          .rst_n(rst_n),
          .s0_gate_en(pwr_enq_s0_en[lane]),
          .credit_gate_en(pwr_enq_credit_en[lane]),
          .gate_force(pwr_force),
          .init_done(stat_init_done),
          .in_valid(top_enq_valid[lane]),
          .in_data(request),
          .in_ready(lanes_enq_ready[lane]),
          .accept(lanes_enq_accept[lane]),
          .valid_s0(lanes_enq_valid_s0[lane]),
          .data_s0(request_s0),
          .out_wr_en(adm_vrd_valid_s3[lane]),
          .out_wr_data({
            adm_vrd_tag_s3[lane*TAG_W+:TAG_W],
            adm_vrd_admit_s3[lane],
            adm_vrd_reason_s3[lane*REASON_W+:REASON_W]
          }),
          .out_valid(lanes_vrd_valid[lane]),
          .out_ready(top_vrd_ready[lane]),
          .out_data(lanes_vrd_data[lane*VRD_W+:VRD_W]),
          .taken(lanes_vrd_taken[lane])
      );

      assign {
        lanes_enq_in_port_s0[lane*PORT_W+:PORT_W],
        lanes_enq_prio_s0[lane*PRIO_W+:PRIO_W],
        lanes_enq_out_port_s0[lane*PORT_W+:PORT_W],
        lanes_enq_queue_s0[lane*PRIO_W+:PRIO_W],
        lanes_enq_len_s0[lane*LEN_W+:LEN_W],
        lanes_enq_tag_s0[lane*TAG_W+:TAG_W]
      } = request_s0;
    end

    // release lanes
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_rel
      wire [REL_W-1:0] request;
      wire [REL_W-1:0] request_s0;

      assign request = {
        top_rel_in_port[lane*PORT_W+:PORT_W],
        top_rel_prio[lane*PRIO_W+:PRIO_W],
        top_rel_out_port[lane*PORT_W+:PORT_W],
        top_rel_queue[lane*PRIO_W+:PRIO_W],
        top_rel_len[lane*LEN_W+:LEN_W],
        top_rel_ect[lane],
        top_rel_tag[lane*TAG_W+:TAG_W]
      };

      bv_lane #(
          .REQ_W(REL_W),
          .OUT_W(RSP_W),
          .DEPTH(RSP_FIFO_DEPTH)
      ) u_lane (
          .clk(clk),
          .rst_n(rst_n),
          .s0_gate_en(pwr_rel_s0_en[lane]),
          .credit_gate_en(pwr_rel_credit_en[lane]),
          .gate_force(pwr_force),
          .init_done(stat_init_done),
          .in_valid(top_rel_valid[lane]),
          .in_data(request),
          .in_ready(lanes_rel_ready[lane]),
          .accept(lanes_rel_accept[lane]),
          .valid_s0(lanes_rel_valid_s0[lane]),
          .data_s0(request_s0),
          .out_wr_en(ecn_rsp_valid_s5[lane]),
          .out_wr_data({
            ecn_rsp_tag_s5[lane*TAG_W+:TAG_W],
            ecn_rsp_mark_s5[lane],
            ecn_rsp_error_s5[lane*RERR_W+:RERR_W]
          }),
          .out_valid(lanes_rsp_valid[lane]),
          .out_ready(top_rsp_ready[lane]),
          .out_data(lanes_rsp_data[lane*RSP_W+:RSP_W]),
          .taken(lanes_rsp_taken[lane])
      );

      assign {
        lanes_rel_in_port_s0[lane*PORT_W+:PORT_W],
        lanes_rel_prio_s0[lane*PRIO_W+:PRIO_W],
        lanes_rel_out_port_s0[lane*PORT_W+:PORT_W],
        lanes_rel_queue_s0[lane*PRIO_W+:PRIO_W],
        lanes_rel_len_s0[lane*LEN_W+:LEN_W],
        lanes_rel_ect_s0[lane],
        lanes_rel_tag_s0[lane*TAG_W+:TAG_W]
      } = request_s0;
    end
  endgenerate

endmodule
