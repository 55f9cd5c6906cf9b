module bv_commit_enq_charge #(
    parameter NUM_PORTS = 2,
    parameter NUM_PRIOS = 2,
    parameter NUM_CELLS = 32
) (
    adm_enq_eff_s3,
    adm_enq_grp_s3,
    adm_enq_que_s3,
    adm_enq_gr_s3,
    adm_enq_gs_s3,
    adm_enq_gh_s3,
    adm_enq_qr_s3,
    acct_g_res_use,
    acct_g_hr_use,
    acct_q_res_use,
    acct_in_sh_use,
    acct_hr_use,
    limit_shared_size,
    limit_hdrm_size,
    limit_grp_reserve,
    limit_grp_hdrm,
    limit_que_reserve,
    kind_fits
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_widths.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SUM_W = CNT_W + 6;

  input wire [1:0] adm_enq_eff_s3;
  input wire [2*GIDX_W-1:0] adm_enq_grp_s3;
  input wire [2*QIDX_W-1:0] adm_enq_que_s3;
  input wire [2*LEN_W-1:0] adm_enq_gr_s3;
  input wire [2*LEN_W-1:0] adm_enq_gs_s3;
  input wire [2*LEN_W-1:0] adm_enq_gh_s3;
  input wire [2*LEN_W-1:0] adm_enq_qr_s3;
  input wire [NUM_GROUPS*CNT_W-1:0] acct_g_res_use;
  input wire [NUM_GROUPS*CNT_W-1:0] acct_g_hr_use;
  input wire [NUM_QUEUES*CNT_W-1:0] acct_q_res_use;
  input wire [CNT_W-1:0] acct_in_sh_use;
  input wire [CNT_W-1:0] acct_hr_use;
  input wire [CNT_W-1:0] limit_shared_size;
  input wire [CNT_W-1:0] limit_hdrm_size;
  input wire [NUM_GROUPS*CNT_W-1:0] limit_grp_reserve;
  input wire [NUM_GROUPS*CNT_W-1:0] limit_grp_hdrm;
  input wire [NUM_QUEUES*CNT_W-1:0] limit_que_reserve;
  output reg [4:0] kind_fits;

  function automatic [SUM_W-1:0] wide;
    input [CNT_W-1:0] value;
    begin
      wide = {{(SUM_W - CNT_W) {1'b0}}, value};
    end
  endfunction

  function automatic [SUM_W-1:0] larger;
    input [SUM_W-1:0] first;
    input [SUM_W-1:0] second;
    begin
      larger = (first > second) ? first : second;
    end
  endfunction

  // charges of both lanes that hit one counter
  function automatic [SUM_W-1:0] charges;
    input [1:0] hit;
    input [2*LEN_W-1:0] field;
    begin
      charges = (hit[0] ? {{(SUM_W - LEN_W) {1'b0}}, field[0+:LEN_W]} : {SUM_W{1'b0}}) +
          (hit[1] ? {{(SUM_W - LEN_W) {1'b0}}, field[LEN_W+:LEN_W]} : {SUM_W{1'b0}});
    end
  endfunction

  // a counter and its limit, and the charges stay at or below the larger of the two
  function automatic fits;
    input [CNT_W-1:0] count;
    input [CNT_W-1:0] limit;
    input [SUM_W-1:0] cells;
    begin
      fits = wide(count) + cells <= larger(wide(count), wide(limit));
    end
  endfunction

  reg [1:0] hit;

  // kinds ordered US, UH, GR, GH, QR
  always @(*) begin
    kind_fits[0] = fits(acct_in_sh_use, limit_shared_size, charges(adm_enq_eff_s3, adm_enq_gs_s3));
    kind_fits[1] = fits(acct_hr_use, limit_hdrm_size, charges(adm_enq_eff_s3, adm_enq_gh_s3));
    kind_fits[4:2] = 3'b111;
    for (int grp = 0; grp < NUM_GROUPS; grp++) begin
      for (int lane = 0; lane < 2; lane++) begin
        hit[lane] = adm_enq_eff_s3[lane] && adm_enq_grp_s3[GIDX_W*lane+:GIDX_W] == grp;
      end
      kind_fits[2] = kind_fits[2] && fits(acct_g_res_use[CNT_W*grp+:CNT_W],
          limit_grp_reserve[CNT_W*grp+:CNT_W], charges(hit, adm_enq_gr_s3));
      kind_fits[3] = kind_fits[3] && fits(acct_g_hr_use[CNT_W*grp+:CNT_W],
          limit_grp_hdrm[CNT_W*grp+:CNT_W], charges(hit, adm_enq_gh_s3));
    end
    for (int que = 0; que < NUM_QUEUES; que++) begin
      for (int lane = 0; lane < 2; lane++) begin
        hit[lane] = adm_enq_eff_s3[lane] && adm_enq_que_s3[QIDX_W*lane+:QIDX_W] == que;
      end
      kind_fits[4] = kind_fits[4] && fits(acct_q_res_use[CNT_W*que+:CNT_W],
          limit_que_reserve[CNT_W*que+:CNT_W], charges(hit, adm_enq_qr_s3));
    end
  end

endmodule
