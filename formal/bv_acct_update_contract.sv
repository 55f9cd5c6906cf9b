module bv_acct_update_contract #(
    parameter NUM_PORTS = 2,
    parameter NUM_PRIOS = 2,
    parameter NUM_CELLS = 32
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
    acct_g_res_use,
    acct_g_sh_use,
    acct_g_hr_use,
    acct_q_res_use,
    acct_q_sh_use,
    acct_in_total,
    acct_out_total,
    acct_in_sh_use,
    acct_out_sh_use,
    acct_hr_use,
    batch_split,
    returns_covered,
    next_within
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
  input wire [NUM_GROUPS*CNT_W-1:0] acct_g_res_use;
  input wire [NUM_GROUPS*CNT_W-1:0] acct_g_sh_use;
  input wire [NUM_GROUPS*CNT_W-1:0] acct_g_hr_use;
  input wire [NUM_QUEUES*CNT_W-1:0] acct_q_res_use;
  input wire [NUM_QUEUES*CNT_W-1:0] acct_q_sh_use;
  input wire [NUM_PORTS*CNT_W-1:0] acct_in_total;
  input wire [NUM_PORTS*CNT_W-1:0] acct_out_total;
  input wire [CNT_W-1:0] acct_in_sh_use;
  input wire [CNT_W-1:0] acct_out_sh_use;
  input wire [CNT_W-1:0] acct_hr_use;
  output reg batch_split;
  output reg returns_covered;
  output reg next_within;

  // a counter plus two charges of LEN_W bits fits without wrapping
  localparam SUM_W = CNT_W + 3;
  localparam [SUM_W-1:0] CELLS = NUM_CELLS;
  localparam NUM_SLOTS = 4;

  // slots ordered {rel1, rel0, enq1, enq0}
  wire [NUM_SLOTS-1:0] slot_eff = {adm_rel_eff_s3, adm_enq_eff_s3};
  wire [NUM_SLOTS*GIDX_W-1:0] slot_grp = {adm_rel_grp_s3, adm_enq_grp_s3};
  wire [NUM_SLOTS*QIDX_W-1:0] slot_que = {adm_rel_que_s3, adm_enq_que_s3};
  wire [NUM_SLOTS*PIDX_W-1:0] slot_in = {adm_rel_in_port_s3, adm_enq_in_port_s3};
  wire [NUM_SLOTS*PIDX_W-1:0] slot_out = {adm_rel_out_port_s3, adm_enq_out_port_s3};
  wire [NUM_SLOTS*LEN_W-1:0] slot_len = {adm_rel_len_s3, adm_enq_len_s3};
  wire [NUM_SLOTS*LEN_W-1:0] slot_gr = {adm_rel_gr_s3, adm_enq_gr_s3};
  wire [NUM_SLOTS*LEN_W-1:0] slot_gs = {adm_rel_gs_s3, adm_enq_gs_s3};
  wire [NUM_SLOTS*LEN_W-1:0] slot_gh = {adm_rel_gh_s3, adm_enq_gh_s3};
  wire [NUM_SLOTS*LEN_W-1:0] slot_qr = {adm_rel_qr_s3, adm_enq_qr_s3};
  wire [NUM_SLOTS*LEN_W-1:0] slot_qs = {adm_rel_qs_s3, adm_enq_qs_s3};

  function automatic [SUM_W-1:0] wide;
    input [CNT_W-1:0] value;
    begin
      wide = {{(SUM_W - CNT_W) {1'b0}}, value};
    end
  endfunction

  function automatic [SUM_W-1:0] part;
    input [NUM_SLOTS*LEN_W-1:0] field;
    input integer slot;
    input hit;
    begin
      part = hit ? {{(SUM_W - LEN_W) {1'b0}}, field[LEN_W*slot+:LEN_W]} : {SUM_W{1'b0}};
    end
  endfunction

  function automatic [CNT_W-1:0] count_at;
    input [NUM_GROUPS*CNT_W-1:0] bus;
    input integer index;
    begin
      count_at = bus[CNT_W*index+:CNT_W];
    end
  endfunction

  // charges and returns of the batch that hit one counter, and the counter they leave
  function automatic covered;
    input [CNT_W-1:0] value;
    input [NUM_SLOTS-1:0] hit;
    input [NUM_SLOTS*LEN_W-1:0] field;
    begin
      covered = part(field, 2, hit[2]) + part(field, 3, hit[3]) <= wide(value);
    end
  endfunction

  function automatic fits_cells;
    input [CNT_W-1:0] value;
    input [NUM_SLOTS-1:0] hit;
    input [NUM_SLOTS*LEN_W-1:0] field;
    reg [SUM_W-1:0] charged;
    reg [SUM_W-1:0] returned;
    begin
      charged = wide(value) + part(field, 0, hit[0]) + part(field, 1, hit[1]);
      returned = part(field, 2, hit[2]) + part(field, 3, hit[3]);
      fits_cells = returned <= charged && charged - returned <= CELLS;
    end
  endfunction

  reg [NUM_SLOTS-1:0] grp_hit;
  reg [NUM_SLOTS-1:0] que_hit;
  reg [NUM_SLOTS-1:0] in_hit;
  reg [NUM_SLOTS-1:0] out_hit;

  always @(*) begin
    // every effective slot fills both views and names the ports of its group and queue
    batch_split = 1'b1;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      batch_split = batch_split && (!slot_eff[slot] || (
          part(slot_gr, slot, 1'b1) + part(slot_gs, slot, 1'b1) + part(slot_gh, slot, 1'b1) ==
          part(slot_len, slot, 1'b1) &&
          part(slot_qr, slot, 1'b1) + part(slot_qs, slot, 1'b1) == part(slot_len, slot, 1'b1) &&
          slot_len[LEN_W*slot+:LEN_W] != 0 &&
          slot_in[PIDX_W*slot+:PIDX_W] == slot_grp[GIDX_W*slot+:GIDX_W] / NUM_PRIOS &&
          slot_out[PIDX_W*slot+:PIDX_W] == slot_que[QIDX_W*slot+:QIDX_W] / NUM_PRIOS));
    end

    // no return larger than its count, and no count past NUM_CELLS after the batch
    returns_covered = 1'b1;
    next_within = 1'b1;
    for (int grp = 0; grp < NUM_GROUPS; grp++) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        grp_hit[slot] = slot_eff[slot] && slot_grp[GIDX_W*slot+:GIDX_W] == grp;
      end
      returns_covered = returns_covered &&
          covered(count_at(acct_g_res_use, grp), grp_hit, slot_gr) &&
          covered(count_at(acct_g_sh_use, grp), grp_hit, slot_gs) &&
          covered(count_at(acct_g_hr_use, grp), grp_hit, slot_gh);
      next_within = next_within && fits_cells(count_at(acct_g_res_use, grp), grp_hit, slot_gr) &&
          fits_cells(count_at(acct_g_sh_use, grp), grp_hit, slot_gs) &&
          fits_cells(count_at(acct_g_hr_use, grp), grp_hit, slot_gh);
    end
    for (int que = 0; que < NUM_QUEUES; que++) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        que_hit[slot] = slot_eff[slot] && slot_que[QIDX_W*slot+:QIDX_W] == que;
      end
      returns_covered = returns_covered &&
          covered(count_at(acct_q_res_use, que), que_hit, slot_qr) &&
          covered(count_at(acct_q_sh_use, que), que_hit, slot_qs);
      next_within = next_within && fits_cells(count_at(acct_q_res_use, que), que_hit, slot_qr) &&
          fits_cells(count_at(acct_q_sh_use, que), que_hit, slot_qs);
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        in_hit[slot]  = slot_eff[slot] && slot_in[PIDX_W*slot+:PIDX_W] == port;
        out_hit[slot] = slot_eff[slot] && slot_out[PIDX_W*slot+:PIDX_W] == port;
      end
      next_within = next_within && fits_cells(count_at(acct_in_total, port), in_hit, slot_len) &&
          fits_cells(count_at(acct_out_total, port), out_hit, slot_len);
    end
    next_within = next_within && fits_cells(acct_in_sh_use, slot_eff, slot_gs) &&
        fits_cells(acct_hr_use, slot_eff, slot_gh) && fits_cells(acct_out_sh_use, slot_eff, slot_qs);
  end

endmodule
