module bv_acct_slot_contract #(
    parameter NUM_PORTS = 2,
    parameter NUM_PRIOS = 2,
    parameter NUM_CELLS = 32,
    parameter ASSUME = 0
) (
    adm_enq_eff_s3,
    adm_enq_grp_s3,
    adm_enq_que_s3,
    adm_enq_in_port_s3,
    adm_enq_out_port_s3,
    adm_enq_len_s3,
    adm_enq_gr_s3,
    adm_enq_gs_s3,
    adm_enq_gh_s3,
    adm_enq_qr_s3,
    adm_enq_qs_s3,
    adm_rel_eff_s3,
    adm_rel_grp_s3,
    adm_rel_que_s3,
    adm_rel_in_port_s3,
    adm_rel_out_port_s3,
    adm_rel_len_s3,
    adm_rel_gr_s3,
    adm_rel_gs_s3,
    adm_rel_gh_s3,
    adm_rel_qr_s3,
    adm_rel_qs_s3,
    gr_total,
    gs_total,
    gh_total,
    qr_total,
    qs_total,
    in_total,
    out_total
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_widths.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [1:0] adm_enq_eff_s3;
  input wire [2*GIDX_W-1:0] adm_enq_grp_s3;
  input wire [2*QIDX_W-1:0] adm_enq_que_s3;
  input wire [2*PIDX_W-1:0] adm_enq_in_port_s3;
  input wire [2*PIDX_W-1:0] adm_enq_out_port_s3;
  input wire [2*LEN_W-1:0] adm_enq_len_s3;
  input wire [2*LEN_W-1:0] adm_enq_gr_s3;
  input wire [2*LEN_W-1:0] adm_enq_gs_s3;
  input wire [2*LEN_W-1:0] adm_enq_gh_s3;
  input wire [2*LEN_W-1:0] adm_enq_qr_s3;
  input wire [2*LEN_W-1:0] adm_enq_qs_s3;
  input wire [1:0] adm_rel_eff_s3;
  input wire [2*GIDX_W-1:0] adm_rel_grp_s3;
  input wire [2*QIDX_W-1:0] adm_rel_que_s3;
  input wire [2*PIDX_W-1:0] adm_rel_in_port_s3;
  input wire [2*PIDX_W-1:0] adm_rel_out_port_s3;
  input wire [2*LEN_W-1:0] adm_rel_len_s3;
  input wire [2*LEN_W-1:0] adm_rel_gr_s3;
  input wire [2*LEN_W-1:0] adm_rel_gs_s3;
  input wire [2*LEN_W-1:0] adm_rel_gh_s3;
  input wire [2*LEN_W-1:0] adm_rel_qr_s3;
  input wire [2*LEN_W-1:0] adm_rel_qs_s3;
  input wire [4*CNT_W-1:0] gr_total;
  input wire [4*CNT_W-1:0] gs_total;
  input wire [4*CNT_W-1:0] gh_total;
  input wire [4*CNT_W-1:0] qr_total;
  input wire [4*CNT_W-1:0] qs_total;
  input wire [4*CNT_W-1:0] in_total;
  input wire [4*CNT_W-1:0] out_total;

  // slots ordered {rel1, rel0, enq1, enq0}, charges added and returns taken in that order
  wire [3:0] slot_eff = {adm_rel_eff_s3, adm_enq_eff_s3};
  wire [4*GIDX_W-1:0] slot_grp = {adm_rel_grp_s3, adm_enq_grp_s3};
  wire [4*QIDX_W-1:0] slot_que = {adm_rel_que_s3, adm_enq_que_s3};
  wire [4*PIDX_W-1:0] slot_in = {adm_rel_in_port_s3, adm_enq_in_port_s3};
  wire [4*PIDX_W-1:0] slot_out = {adm_rel_out_port_s3, adm_enq_out_port_s3};

  function automatic [CNT_W-1:0] routed;
    input [3:0] hit;
    input [2*LEN_W-1:0] charge;
    input [2*LEN_W-1:0] ret;
    begin
      routed = (hit[0] ? charge[0+:LEN_W] : {LEN_W{1'b0}}) +
          (hit[1] ? charge[LEN_W+:LEN_W] : {LEN_W{1'b0}}) -
          (hit[2] ? ret[0+:LEN_W] : {LEN_W{1'b0}}) - (hit[3] ? ret[LEN_W+:LEN_W] : {LEN_W{1'b0}});
    end
  endfunction

  reg holds;
  reg [3:0] same_grp;
  reg [3:0] same_que;
  reg [3:0] same_in;
  reg [3:0] same_out;

  // each slot carries the whole change of the counter it targets, modulo 2^CNT_W
  always @(*) begin
    holds = 1'b1;
    for (int slot = 0; slot < 4; slot++) begin
      for (int other = 0; other < 4; other++) begin
        same_grp[other] = slot_eff[other] &&
            slot_grp[GIDX_W*other+:GIDX_W] == slot_grp[GIDX_W*slot+:GIDX_W];
        same_que[other] = slot_eff[other] &&
            slot_que[QIDX_W*other+:QIDX_W] == slot_que[QIDX_W*slot+:QIDX_W];
        same_in[other] = slot_eff[other] &&
            slot_in[PIDX_W*other+:PIDX_W] == slot_in[PIDX_W*slot+:PIDX_W];
        same_out[other] = slot_eff[other] &&
            slot_out[PIDX_W*other+:PIDX_W] == slot_out[PIDX_W*slot+:PIDX_W];
      end
      holds = holds &&
          gr_total[CNT_W*slot+:CNT_W] == routed(same_grp, adm_enq_gr_s3, adm_rel_gr_s3) &&
          gs_total[CNT_W*slot+:CNT_W] == routed(same_grp, adm_enq_gs_s3, adm_rel_gs_s3) &&
          gh_total[CNT_W*slot+:CNT_W] == routed(same_grp, adm_enq_gh_s3, adm_rel_gh_s3) &&
          qr_total[CNT_W*slot+:CNT_W] == routed(same_que, adm_enq_qr_s3, adm_rel_qr_s3) &&
          qs_total[CNT_W*slot+:CNT_W] == routed(same_que, adm_enq_qs_s3, adm_rel_qs_s3) &&
          in_total[CNT_W*slot+:CNT_W] == routed(same_in, adm_enq_len_s3, adm_rel_len_s3) &&
          out_total[CNT_W*slot+:CNT_W] == routed(same_out, adm_enq_len_s3, adm_rel_len_s3);
    end
  end

  generate
    if (ASSUME) begin : g_assume
      always @(*) begin
        assume (holds);
      end
    end else begin : g_assert
      always @(*) begin
        assert (holds);
      end
    end
  endgenerate

endmodule
