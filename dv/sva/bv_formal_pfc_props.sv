module bv_formal_pfc_props #(
    parameter NUM_PORTS = 4,
    parameter NUM_PRIOS = 8,
    parameter NUM_CELLS = 16384
) (
    clk,
    rst_n,
    cfg_shared_size,
    cfg_gsel,
    cfg_gprof_alpha,
    cfg_gprof_lossless,
    cfg_gprof_xon_offset,
    cfg_pfc_en,
    acct_g_sh_use,
    acct_g_hr_use,
    acct_in_sh_use,
    pfc_ready,
    pfc_xoff,
    pfc_xoff_next,
    pfc_pending
);

  // shared include, most of its constants belong to other units
  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_widths.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};
  localparam WIDE_W = CNT_W + 4;

  input clk;
  input rst_n;
  input [CNT_W-1:0] cfg_shared_size;
  input [NUM_GROUPS*PROF_SEL_W-1:0] cfg_gsel;
  input [NUM_GPROF*ALPHA_W-1:0] cfg_gprof_alpha;
  input [NUM_GPROF-1:0] cfg_gprof_lossless;
  input [NUM_GPROF*CNT_W-1:0] cfg_gprof_xon_offset;
  input [NUM_PORTS-1:0] cfg_pfc_en;
  input [NUM_GROUPS*CNT_W-1:0] acct_g_sh_use;
  input [NUM_GROUPS*CNT_W-1:0] acct_g_hr_use;
  input [CNT_W-1:0] acct_in_sh_use;
  input [NUM_PORTS-1:0] pfc_ready;
  input [NUM_GROUPS-1:0] pfc_xoff;
  input [NUM_GROUPS-1:0] pfc_xoff_next;
  input [NUM_GROUPS-1:0] pfc_pending;

  // threshold and xon level of the interface specification
  function automatic [CNT_W-1:0] group_threshold(input [CNT_W-1:0] free, input [ALPHA_W-1:0] alpha);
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

  function automatic [CNT_W-1:0] floor_sub(input [CNT_W-1:0] minuend, input [CNT_W-1:0] subtrahend);
    begin
      floor_sub = (minuend > subtrahend) ? minuend - subtrahend : {CNT_W{1'b0}};
    end
  endfunction

  // flops start random in simulation, so nothing is checked before a reset has been seen
  reg reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  wire checking = rst_n && reset_seen;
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
        wire xoff_now = pfc_xoff_next[GROUP];
        wire pending = pfc_pending[GROUP];
        wire expect_xoff = eligible && (set || (xoff && !clear));

        // conditions of the previous cycle, in registers rather than $past
        reg was_set;
        reg was_empty_clear;
        reg was_ineligible;
        reg was_expect;
        reg was_xoff;
        reg was_stalled;
        reg was_checking;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            was_checking <= 1'b0;
          end else begin
            was_checking <= reset_seen;
          end
        end

        always @(posedge clk) begin
          was_set <= eligible && set;
          was_empty_clear <= eligible && empty && !xoff;
          was_ineligible <= !eligible;
          was_expect <= expect_xoff;
          was_xoff <= xoff;
          was_stalled <= pending && !pfc_ready[port];
        end

        // xoff in the cycle the group is at or above its threshold, and in the next
        a_formal_xoff_at_threshold :
        assert property (@(posedge clk) disable iff (!checking) eligible && set |-> xoff_now);

        a_formal_xoff_state_at_threshold :
        assert property (@(posedge clk) disable iff (!(checking && was_checking)) was_set |-> xoff);

        // hysteresis, held down to the xon level and cleared below it
        a_formal_xoff_held_above_xon :
        assert property (@(posedge clk) disable iff (!checking)
            eligible && xoff && !clear |-> xoff_now);

        a_formal_xoff_clear_below_xon :
        assert property (@(posedge clk) disable iff (!checking) clear && !set |-> !xoff_now);

        // empty or ineligible groups
        a_formal_empty_stays_clear :
        assert property (@(posedge clk) disable iff (!(checking && was_checking))
            was_empty_clear |-> !xoff);

        a_formal_ineligible_leaves :
        assert property (@(posedge clk) disable iff (!(checking && was_checking))
            was_ineligible |-> !xoff);

        // state update of the specification
        a_formal_xoff_update :
        assert property (@(posedge clk) disable iff (!(checking && was_checking))
            xoff == was_expect);

        // a change is pending and a stalled request stays pending
        a_formal_change_pending :
        assert property (@(posedge clk) disable iff (!(checking && was_checking))
            xoff != was_xoff |-> pending);

        a_formal_stall_pending :
        assert property (@(posedge clk) disable iff (!(checking && was_checking))
            was_stalled |-> pending);
      end
    end
  endgenerate

endmodule

bind bv_pfc bv_formal_pfc_props #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_PRIOS(NUM_PRIOS),
    .NUM_CELLS(NUM_CELLS)
) u_formal_pfc_props (
    .clk                 (clk),
    .rst_n               (rst_n),
    .cfg_shared_size     (cfg_shared_size),
    .cfg_gsel            (cfg_gsel),
    .cfg_gprof_alpha     (cfg_gprof_alpha),
    .cfg_gprof_lossless  (cfg_gprof_lossless),
    .cfg_gprof_xon_offset(cfg_gprof_xon_offset),
    .cfg_pfc_en          (cfg_pfc_en),
    .acct_g_sh_use       (acct_g_sh_use),
    .acct_g_hr_use       (acct_g_hr_use),
    .acct_in_sh_use      (acct_in_sh_use),
    .pfc_ready           (pfc_ready),
    .pfc_xoff            (pfc_xoff),
    .pfc_xoff_next       (pfc_xoff_next),
    .pfc_pending         (pfc_pending)
);
