module bv_adm_enq_window_formal (
    clk,
    rst_n
);

  localparam NUM_PORTS = 2;
  localparam NUM_PRIOS = 2;
  localparam NUM_CELLS = 32;
  localparam ROOM_W = 13;
  localparam PART_W = 7;

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_widths.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // every other input of bv_adm is left open and driven freely
  bv_adm #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PRIOS(NUM_PRIOS),
      .NUM_CELLS(NUM_CELLS)
  ) u_adm (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // reset in the first cycle only
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    assume (rst_n == started);
  end

  wire in_window;

  bv_adm_enq_window #(
      .ROOM_W(ROOM_W),
      .PART_W(PART_W)
  ) u_window (
      .enq_len_s2     (u_adm.u_enq.enq_len_s2),
      .enq_len_pair_s2(u_adm.u_enq.enq_len_pair_s2),
      .enq_live_s2    (u_adm.u_enq.enq_live_s2),
      .enq_lossless_s2(u_adm.u_enq.enq_lossless_s2),
      .enq_room_gr_s2 (u_adm.u_enq.enq_room_gr_s2),
      .enq_room_gs_s2 (u_adm.u_enq.enq_room_gs_s2),
      .enq_room_gh_s2 (u_adm.u_enq.enq_room_gh_s2),
      .enq_room_qr_s2 (u_adm.u_enq.enq_room_qr_s2),
      .enq_room_qs_s2 (u_adm.u_enq.enq_room_qs_s2),
      .pool_room_us_s2(u_adm.u_enq.pool_room_us_s2),
      .pool_room_uh_s2(u_adm.u_enq.pool_room_uh_s2),
      .enq_same_grp_s2(u_adm.u_enq.enq_same_grp_s2),
      .in_window      (in_window)
  );

  // S1 registers of a request, loaded together with its valid
  wire [1:0] valid_s1 = u_adm.u_operands.enq_valid_s1;
  wire [1:0] malformed_s1 = u_adm.u_operands.enq_malformed_s1;
  wire [2*LEN_W-1:0] len_s1 = u_adm.u_operands.enq_len_s1;
  wire [2*GIDX_W-1:0] grp_s1 = u_adm.u_operands.enq_grp_s1;
  wire [1:0] lossless_s1 = u_adm.u_operands.enq_lossless_s1;

  reg stage1_consistent;

  always @(*) begin
    stage1_consistent = valid_s1 != 2'b11 || grp_s1[0+:GIDX_W] != grp_s1[GIDX_W+:GIDX_W] ||
        lossless_s1[0] == lossless_s1[1];
    for (int lane = 0; lane < 2; lane++) begin
      stage1_consistent = stage1_consistent && (!valid_s1[lane] || malformed_s1[lane] ||
          len_s1[LEN_W*lane+:LEN_W] != 0);
    end
  end

  always @(*) begin
    if (started && rst_n) begin
      assert (stage1_consistent);
      assert (in_window);
    end
  end

endmodule
