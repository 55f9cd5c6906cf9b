module bv_pfc_formal (
    clk,
    rst_n,
    pwr_force,
    cfg_shared_size,
    cfg_gsel,
    cfg_gprof_alpha,
    cfg_gprof_lossless,
    cfg_gprof_xon_offset,
    cfg_pfc_en,
    cfg_pfc_quanta,
    cfg_pfc_refresh,
    acct_g_sh_use,
    acct_g_hr_use,
    acct_in_sh_use,
    pfc_ready
);

  localparam NUM_PORTS = 2;
  localparam NUM_PRIOS = 2;
  localparam NUM_CELLS = 32;

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_widths.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};
  localparam WIDE_W = CNT_W + 4;

  input wire clk;
  input wire rst_n;
  // free, so the proof holds with the gates forced open or not
  input wire pwr_force;
  input wire [CNT_W-1:0] cfg_shared_size;
  input wire [NUM_GROUPS*PROF_SEL_W-1:0] cfg_gsel;
  input wire [NUM_GPROF*ALPHA_W-1:0] cfg_gprof_alpha;
  input wire [NUM_GPROF-1:0] cfg_gprof_lossless;
  input wire [NUM_GPROF*CNT_W-1:0] cfg_gprof_xon_offset;
  input wire [NUM_PORTS-1:0] cfg_pfc_en;
  input wire [NUM_PORTS*QUANTA_W-1:0] cfg_pfc_quanta;
  input wire [NUM_PORTS*REFRESH_W-1:0] cfg_pfc_refresh;
  input wire [NUM_GROUPS*CNT_W-1:0] acct_g_sh_use;
  input wire [NUM_GROUPS*CNT_W-1:0] acct_g_hr_use;
  input wire [CNT_W-1:0] acct_in_sh_use;
  input wire [NUM_PORTS-1:0] pfc_ready;

  wire [NUM_PORTS-1:0] pfc_valid;
  wire [NUM_PORTS*PFC_CLASSES-1:0] pfc_class_en;
  wire [NUM_PORTS*PFC_CLASSES*QUANTA_W-1:0] pfc_quanta;
  wire [NUM_GROUPS-1:0] pfc_xoff;

  bv_pfc #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PRIOS(NUM_PRIOS),
      .NUM_CELLS(NUM_CELLS)
  ) u_pfc (
      .clk                 (clk),
      .rst_n               (rst_n),
      .pwr_force           (pwr_force),
      .cfg_shared_size     (cfg_shared_size),
      .cfg_gsel            (cfg_gsel),
      .cfg_gprof_alpha     (cfg_gprof_alpha),
      .cfg_gprof_lossless  (cfg_gprof_lossless),
      .cfg_gprof_xon_offset(cfg_gprof_xon_offset),
      .cfg_pfc_en          (cfg_pfc_en),
      .cfg_pfc_quanta      (cfg_pfc_quanta),
      .cfg_pfc_refresh     (cfg_pfc_refresh),
      .acct_g_sh_use       (acct_g_sh_use),
      .acct_g_hr_use       (acct_g_hr_use),
      .acct_in_sh_use      (acct_in_sh_use),
      .pfc_valid           (pfc_valid),
      .pfc_ready           (pfc_ready),
      .pfc_class_en        (pfc_class_en),
      .pfc_quanta          (pfc_quanta),
      .pfc_xoff            (pfc_xoff)
  );

  // reset in the first cycle only
  reg started = 1'b0;
  reg checked = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
    checked <= rst_n;
  end

  always @(*) begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end

  // threshold and xon level written from the interface specification
  function [CNT_W-1:0] group_threshold;
    input [CNT_W-1:0] free;
    input [ALPHA_W-1:0] alpha;
    reg [WIDE_W-1:0] wide;
    begin
      if (alpha < ALPHA_ONE) begin
        group_threshold = free >> (ALPHA_ONE - alpha);
      end else begin
        wide = {4'b0000, free} << (alpha - ALPHA_ONE);
        group_threshold = (wide > {4'b0000, CNT_MAX}) ? CNT_MAX : wide[CNT_W-1:0];
      end
    end
  endfunction

  function [CNT_W-1:0] floor_sub;
    input [CNT_W-1:0] minuend;
    input [CNT_W-1:0] subtrahend;
    begin
      floor_sub = (minuend > subtrahend) ? minuend - subtrahend : {CNT_W{1'b0}};
    end
  endfunction

  wire [CNT_W-1:0] shared_free = floor_sub(cfg_shared_size, acct_in_sh_use);

  genvar port;
  genvar prio;

  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
      for (prio = 0; prio < NUM_PRIOS; prio = prio + 1) begin : g_prio
        localparam GROUP = port * NUM_PRIOS + prio;

        wire [PROF_SEL_W-1:0] profile = cfg_gsel[GROUP*PROF_SEL_W+:PROF_SEL_W];
        wire eligible = cfg_gprof_lossless[profile] && cfg_pfc_en[port];
        wire [CNT_W-1:0] shared_use = acct_g_sh_use[GROUP*CNT_W+:CNT_W];
        wire [CNT_W-1:0] hdrm_use = acct_g_hr_use[GROUP*CNT_W+:CNT_W];
        wire [CNT_W-1:0] threshold = group_threshold(
            shared_free, cfg_gprof_alpha[profile*ALPHA_W+:ALPHA_W]
        );
        wire [CNT_W-1:0] xon_level = floor_sub(
            threshold, cfg_gprof_xon_offset[profile*CNT_W+:CNT_W]
        );
        wire set = hdrm_use != 0 || (shared_use != 0 && shared_use >= threshold);
        wire clear = hdrm_use == 0 && (shared_use == 0 || shared_use < xon_level);
        wire empty = shared_use == 0 && hdrm_use == 0;
        wire xoff = pfc_xoff[GROUP];
        wire xoff_now = u_pfc.pfc_xoff_next[GROUP];
        wire pending = u_pfc.pfc_pending[GROUP];
        wire expect_xoff = eligible && (set || (xoff && !clear));

        // conditions of the previous cycle
        reg was_set;
        reg was_empty_clear;
        reg was_ineligible;
        reg was_expect;
        reg was_xoff;
        reg was_stalled;

        always @(posedge clk) begin
          was_set <= eligible && set;
          was_empty_clear <= eligible && empty && !xoff;
          was_ineligible <= !eligible;
          was_expect <= expect_xoff;
          was_xoff <= xoff;
          was_stalled <= pending && !pfc_ready[port];
        end

        always @(*) begin
          if (checked && rst_n) begin
            // xoff in the cycle the group is at or above its threshold, and in the next
            assert (!(eligible && set) || xoff_now);
            assert (!was_set || xoff);

            // hysteresis, held down to the xon level and cleared below it
            assert (!(eligible && xoff && !clear) || xoff_now);
            assert (!(clear && !set) || !xoff_now);

            // empty eligible group stays clear
            assert (!was_empty_clear || !xoff);

            // ineligible group leaves xoff after one cycle
            assert (!was_ineligible || !xoff);

            // state update of the specification
            assert (xoff == was_expect);

            // a change is pending and a stalled request stays pending
            assert (xoff == was_xoff || pending);
            assert (!was_stalled || pending);
          end
        end
      end
    end
  endgenerate

endmodule
