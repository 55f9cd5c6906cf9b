module bv_acct_formal (
    clk,
    rst_n,
    top_enq_valid_s0,
    top_rel_valid_s0,
    adm_enq_grp_s0,
    adm_enq_que_s0,
    adm_rel_grp_s0,
    adm_rel_que_s0,
    adm_enq_grp_s1,
    adm_enq_que_s1,
    adm_rel_grp_s1,
    adm_rel_que_s1,
    adm_rel_valid_s1,
    adm_enq_que_s2,
    adm_rel_que_s2,
    adm_enq_len_s2,
    adm_rel_len_s2,
    adm_rel_valid_s2,
    adm_enq_eff_s2,
    adm_rel_eff_s2,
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
    adm_rel_qs_s3
);

  localparam NUM_PORTS = 2;
  localparam NUM_PRIOS = 2;
  localparam NUM_CELLS = 32;

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_widths.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [2-1:0] top_enq_valid_s0;
  input wire [2-1:0] top_rel_valid_s0;
  input wire [2*GIDX_W-1:0] adm_enq_grp_s0;
  input wire [2*QIDX_W-1:0] adm_enq_que_s0;
  input wire [2*GIDX_W-1:0] adm_rel_grp_s0;
  input wire [2*QIDX_W-1:0] adm_rel_que_s0;
  input wire [2*GIDX_W-1:0] adm_enq_grp_s1;
  input wire [2*QIDX_W-1:0] adm_enq_que_s1;
  input wire [2*GIDX_W-1:0] adm_rel_grp_s1;
  input wire [2*QIDX_W-1:0] adm_rel_que_s1;
  input wire [2-1:0] adm_rel_valid_s1;
  input wire [2*QIDX_W-1:0] adm_enq_que_s2;
  input wire [2*QIDX_W-1:0] adm_rel_que_s2;
  input wire [2*LEN_W-1:0] adm_enq_len_s2;
  input wire [2*LEN_W-1:0] adm_rel_len_s2;
  input wire [2-1:0] adm_rel_valid_s2;
  input wire [2-1:0] adm_enq_eff_s2;
  input wire [2-1:0] adm_rel_eff_s2;
  input wire [2-1:0] adm_enq_eff_s3;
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
  input wire [2-1:0] adm_rel_eff_s3;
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

  bv_acct #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PRIOS(NUM_PRIOS),
      .NUM_CELLS(NUM_CELLS)
  ) u_acct (
      .clk                  (clk),
      .rst_n                (rst_n),
      .top_enq_valid_s0     (top_enq_valid_s0),
      .top_rel_valid_s0     (top_rel_valid_s0),
      .adm_enq_grp_s0       (adm_enq_grp_s0),
      .adm_enq_que_s0       (adm_enq_que_s0),
      .adm_rel_grp_s0       (adm_rel_grp_s0),
      .adm_rel_que_s0       (adm_rel_que_s0),
      .adm_enq_grp_s1       (adm_enq_grp_s1),
      .adm_enq_que_s1       (adm_enq_que_s1),
      .adm_rel_grp_s1       (adm_rel_grp_s1),
      .adm_rel_que_s1       (adm_rel_que_s1),
      .adm_rel_valid_s1     (adm_rel_valid_s1),
      .adm_enq_que_s2       (adm_enq_que_s2),
      .adm_rel_que_s2       (adm_rel_que_s2),
      .adm_enq_len_s2       (adm_enq_len_s2),
      .adm_rel_len_s2       (adm_rel_len_s2),
      .adm_rel_valid_s2     (adm_rel_valid_s2),
      .adm_enq_eff_s2       (adm_enq_eff_s2),
      .adm_rel_eff_s2       (adm_rel_eff_s2),
      .adm_enq_eff_s3       (adm_enq_eff_s3),
      .adm_enq_grp_s3       (adm_enq_grp_s3),
      .adm_enq_que_s3       (adm_enq_que_s3),
      .adm_enq_in_port_s3   (adm_enq_in_port_s3),
      .adm_enq_out_port_s3  (adm_enq_out_port_s3),
      .adm_enq_len_s3       (adm_enq_len_s3),
      .adm_enq_gr_s3        (adm_enq_gr_s3),
      .adm_enq_gs_s3        (adm_enq_gs_s3),
      .adm_enq_gh_s3        (adm_enq_gh_s3),
      .adm_enq_qr_s3        (adm_enq_qr_s3),
      .adm_enq_qs_s3        (adm_enq_qs_s3),
      .adm_rel_eff_s3       (adm_rel_eff_s3),
      .adm_rel_grp_s3       (adm_rel_grp_s3),
      .adm_rel_que_s3       (adm_rel_que_s3),
      .adm_rel_in_port_s3   (adm_rel_in_port_s3),
      .adm_rel_out_port_s3  (adm_rel_out_port_s3),
      .adm_rel_len_s3       (adm_rel_len_s3),
      .adm_rel_gr_s3        (adm_rel_gr_s3),
      .adm_rel_gs_s3        (adm_rel_gs_s3),
      .adm_rel_gh_s3        (adm_rel_gh_s3),
      .adm_rel_qr_s3        (adm_rel_qr_s3),
      .adm_rel_qs_s3        (adm_rel_qs_s3),
      .acct_pool_us_s0      (),
      .acct_pool_uh_s0      (),
      .acct_enq_gr_s1       (),
      .acct_enq_gs_s1       (),
      .acct_enq_gh_s1       (),
      .acct_enq_qr_s1       (),
      .acct_enq_qs_s1       (),
      .acct_rel_gr_s1       (),
      .acct_rel_gs_s1       (),
      .acct_rel_gh_s1       (),
      .acct_rel_qr_s1       (),
      .acct_rel_qs_s1       (),
      .acct_g_res_use       (),
      .acct_g_sh_use        (),
      .acct_g_hr_use        (),
      .acct_q_res_use       (),
      .acct_q_sh_use        (),
      .acct_in_total        (),
      .acct_out_total       (),
      .acct_in_sh_use       (),
      .acct_out_sh_use      (),
      .acct_hr_use          (),
      .acct_rel_depth_s3    (),
      .acct_rel_depth_end_s3()
  );

  bv_acct_slot_contract #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PRIOS(NUM_PRIOS),
      .NUM_CELLS(NUM_CELLS),
      .ASSUME   (0)
  ) u_contract (
      .adm_enq_eff_s3     (adm_enq_eff_s3),
      .adm_enq_grp_s3     (adm_enq_grp_s3),
      .adm_enq_que_s3     (adm_enq_que_s3),
      .adm_enq_in_port_s3 (adm_enq_in_port_s3),
      .adm_enq_out_port_s3(adm_enq_out_port_s3),
      .adm_enq_len_s3     (adm_enq_len_s3),
      .adm_enq_gr_s3      (adm_enq_gr_s3),
      .adm_enq_gs_s3      (adm_enq_gs_s3),
      .adm_enq_gh_s3      (adm_enq_gh_s3),
      .adm_enq_qr_s3      (adm_enq_qr_s3),
      .adm_enq_qs_s3      (adm_enq_qs_s3),
      .adm_rel_eff_s3     (adm_rel_eff_s3),
      .adm_rel_grp_s3     (adm_rel_grp_s3),
      .adm_rel_que_s3     (adm_rel_que_s3),
      .adm_rel_in_port_s3 (adm_rel_in_port_s3),
      .adm_rel_out_port_s3(adm_rel_out_port_s3),
      .adm_rel_len_s3     (adm_rel_len_s3),
      .adm_rel_gr_s3      (adm_rel_gr_s3),
      .adm_rel_gs_s3      (adm_rel_gs_s3),
      .adm_rel_gh_s3      (adm_rel_gh_s3),
      .adm_rel_qr_s3      (adm_rel_qr_s3),
      .adm_rel_qs_s3      (adm_rel_qs_s3),
      .gr_total           (u_acct.gr_total),
      .gs_total           (u_acct.gs_total),
      .gh_total           (u_acct.gh_total),
      .qr_total           (u_acct.qr_total),
      .qs_total           (u_acct.qs_total),
      .in_total           (u_acct.in_total),
      .out_total          (u_acct.out_total)
  );

endmodule
