module bv_pfc_checker #(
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
    cfg_pfc_quanta,
    acct_g_sh_use,
    acct_g_hr_use,
    acct_in_sh_use,
    pfc_valid,
    pfc_ready,
    pfc_class_en,
    pfc_quanta,
    pfc_xoff,
    pfc_xoff_next,
    pfc_pending,
    pfc_refresh_timer,
    state_gate_en,
    timer_gate_en
);

  // shared include, most of its constants belong to other units
  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_widths.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};
  localparam SHIFT_HEAD_W = 4;
  localparam WIDE_W = CNT_W + SHIFT_HEAD_W;

  input clk;
  input rst_n;
  input [CNT_W-1:0] cfg_shared_size;
  input [NUM_GROUPS*PROF_SEL_W-1:0] cfg_gsel;
  input [NUM_GPROF*ALPHA_W-1:0] cfg_gprof_alpha;
  input [NUM_GPROF-1:0] cfg_gprof_lossless;
  input [NUM_GPROF*CNT_W-1:0] cfg_gprof_xon_offset;
  input [NUM_PORTS-1:0] cfg_pfc_en;
  input [NUM_PORTS*QUANTA_W-1:0] cfg_pfc_quanta;
  input [NUM_GROUPS*CNT_W-1:0] acct_g_sh_use;
  input [NUM_GROUPS*CNT_W-1:0] acct_g_hr_use;
  input [CNT_W-1:0] acct_in_sh_use;
  input [NUM_PORTS-1:0] pfc_valid;
  input [NUM_PORTS-1:0] pfc_ready;
  input [NUM_PORTS*PFC_CLASSES-1:0] pfc_class_en;
  input [NUM_PORTS*PFC_CLASSES*QUANTA_W-1:0] pfc_quanta;
  input [NUM_GROUPS-1:0] pfc_xoff;
  input [NUM_GROUPS-1:0] pfc_xoff_next;
  input [NUM_GROUPS-1:0] pfc_pending;
  input [NUM_GROUPS*REFRESH_W-1:0] pfc_refresh_timer;
  input [NUM_GROUPS-1:0] state_gate_en;
  input [NUM_GROUPS-1:0] timer_gate_en;

  // threshold from free pool and alpha code
  function automatic [CNT_W-1:0] group_threshold(input [CNT_W-1:0] free, input [ALPHA_W-1:0] alpha);
    reg [WIDE_W-1:0] wide;
    begin
      if (alpha < ALPHA_ONE) begin
        group_threshold = free >> (ALPHA_ONE - alpha);
      end else begin
        wide = {{SHIFT_HEAD_W{1'b0}}, free} << (alpha - ALPHA_ONE);
        group_threshold = (wide > {{SHIFT_HEAD_W{1'b0}}, CNT_MAX}) ? CNT_MAX : wide[CNT_W-1:0];
      end
    end
  endfunction

  // nothing is checked before the first reset, because flops start random in simulation
  reg  reset_seen;
  wire checking;

  initial reset_seen = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  assign checking = rst_n && reset_seen;

  wire [CNT_W-1:0] shared_free;

  // clock gate groups, the update terms recomputed from the ports
  wire [2*NUM_GROUPS-1:0] state_flops;
  wire [NUM_GROUPS-1:0] state_update;
  wire [NUM_GROUPS-1:0] timer_update;

  assign shared_free = (cfg_shared_size > acct_in_sh_use) ?
      cfg_shared_size - acct_in_sh_use : {CNT_W{1'b0}};

  genvar port;
  genvar prio;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port

      // stream valid
      a_valid_or :
      assert property (@(posedge clk) disable iff (!checking)
          pfc_valid[port] == |pfc_pending[port*NUM_PRIOS+:NUM_PRIOS]);

      for (prio = 0; prio < PFC_CLASSES; prio = prio + 1) begin : g_class
        localparam CLASS = port * PFC_CLASSES + prio;

        if (prio >= NUM_PRIOS) begin : g_unused

          // classes outside the build
          a_unused_class :
          assert property (@(posedge clk) disable iff (!checking)
              !pfc_class_en[CLASS] && pfc_quanta[CLASS*QUANTA_W+:QUANTA_W] == {QUANTA_W{1'b0}});

        end else begin : g_group
          localparam GROUP = port * NUM_PRIOS + prio;

          wire [PROF_SEL_W-1:0] profile;
          wire eligible;
          wire [CNT_W-1:0] shared_use;
          wire [CNT_W-1:0] hdrm_use;
          wire [CNT_W-1:0] threshold;
          wire [CNT_W-1:0] xon_offset;
          wire [CNT_W-1:0] xon_level;
          wire at_threshold;
          wire below_xon;
          wire empty;
          wire [REFRESH_W-1:0] timer;
          reg threshold_seen;
          reg empty_clear_seen;
          reg steady_take_seen;
          reg expiry_seen;

          assign profile = cfg_gsel[GROUP*PROF_SEL_W+:PROF_SEL_W];
          assign eligible = cfg_gprof_lossless[profile] && cfg_pfc_en[port];
          assign shared_use = acct_g_sh_use[GROUP*CNT_W+:CNT_W];
          assign hdrm_use = acct_g_hr_use[GROUP*CNT_W+:CNT_W];
          assign threshold = group_threshold(
              shared_free, cfg_gprof_alpha[profile*ALPHA_W+:ALPHA_W]
          );
          assign at_threshold = hdrm_use != 0 || (shared_use != 0 && shared_use >= threshold);
          assign xon_offset = cfg_gprof_xon_offset[profile*CNT_W+:CNT_W];
          assign xon_level = (threshold > xon_offset) ? threshold - xon_offset : {CNT_W{1'b0}};
          assign below_xon = hdrm_use == 0 && (shared_use == 0 || shared_use < xon_level);
          assign empty = shared_use == 0 && hdrm_use == 0;
          assign timer = pfc_refresh_timer[GROUP*REFRESH_W+:REFRESH_W];

          // a change of X, a take or an expiry, and a reload or count of R
          wire take;

          assign take = pfc_pending[GROUP] && pfc_ready[port];
          assign state_update[GROUP] = pfc_xoff_next[GROUP] != pfc_xoff[GROUP] || take ||
              (pfc_xoff[GROUP] && timer == 1);
          assign timer_update[GROUP] = pfc_xoff[GROUP] && (take || timer != 0);
          assign state_flops[2*GROUP+:2] = {pfc_xoff[GROUP], pfc_pending[GROUP]};

          // conditions of the previous cycle
          // these are registered here because Verilator 5.052 under cocotb returns wrong
          // $past values for wires declared in the checker
          always @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              threshold_seen <= 1'b0;
              empty_clear_seen <= 1'b0;
              steady_take_seen <= 1'b0;
              expiry_seen <= 1'b0;
            end else begin
              threshold_seen <= eligible && at_threshold;
              empty_clear_seen <= eligible && empty && !pfc_xoff[GROUP];
              steady_take_seen <= pfc_pending[GROUP] && pfc_ready[port] &&
                  pfc_xoff_next[GROUP] == pfc_xoff[GROUP];
              expiry_seen <= pfc_xoff[GROUP] && timer == 1 &&
                  !(pfc_pending[GROUP] && pfc_ready[port]);
            end
          end

          // payload
          a_class_en :
          assert property (@(posedge clk) disable iff (!checking)
              pfc_class_en[CLASS] == pfc_pending[GROUP]);

          a_quanta :
          assert property (@(posedge clk) disable iff (!checking)
              pfc_quanta[CLASS*QUANTA_W+:QUANTA_W] ==
              ((pfc_pending[GROUP] && pfc_xoff[GROUP]) ?
              cfg_pfc_quanta[port*QUANTA_W+:QUANTA_W] : {QUANTA_W{1'b0}}));

          // state changes and stalls
          a_change_pending :
          assert property (@(posedge clk) disable iff (!checking) pfc_xoff[GROUP] != $past(
              pfc_xoff[GROUP]
          ) |-> pfc_pending[GROUP]);

          a_stall_hold :
          assert property (@(posedge clk) disable iff (!checking)
              pfc_pending[GROUP] && !pfc_ready[port] |=> pfc_pending[GROUP]);

          // take and refresh
          a_take_clears :
          assert property (@(posedge clk) disable iff (!checking)
              steady_take_seen |-> !pfc_pending[GROUP]);

          a_expiry_raises :
          assert property (@(posedge clk) disable iff (!checking) expiry_seen |-> pfc_pending[GROUP]);

          // xoff at threshold
          a_xoff_at_threshold :
          assert property (@(posedge clk) disable iff (!checking)
              eligible && at_threshold |-> pfc_xoff_next[GROUP]);

          a_xoff_state_at_threshold :
          assert property (@(posedge clk) disable iff (!checking) threshold_seen |-> pfc_xoff[GROUP]);

          // hysteresis band
          a_xoff_holds_above_xon :
          assert property (@(posedge clk) disable iff (!checking)
              eligible && pfc_xoff[GROUP] && !below_xon |-> pfc_xoff_next[GROUP]);

          a_xon_below_level :
          assert property (@(posedge clk) disable iff (!checking)
              !at_threshold && below_xon |-> !pfc_xoff_next[GROUP]);

          a_no_xoff_between :
          assert property (@(posedge clk) disable iff (!checking)
              !at_threshold && !pfc_xoff[GROUP] |-> !pfc_xoff_next[GROUP]);

          // empty or ineligible groups
          a_empty_no_xoff :
          assert property (@(posedge clk) disable iff (!checking) empty |-> !pfc_xoff_next[GROUP]);

          a_empty_eligible_stays_clear :
          assert property (@(posedge clk) disable iff (!checking)
              empty_clear_seen |-> !pfc_xoff[GROUP]);

          a_ineligible_no_xoff :
          assert property (@(posedge clk) disable iff (!checking) !eligible |-> !pfc_xoff_next[GROUP]);

          // timer clock enable
          // $stable takes the bus slice for the same reason
          a_idle_timer :
          assert property (@(posedge clk) disable iff (!checking) !pfc_xoff[GROUP] |=> $stable(
              pfc_refresh_timer[GROUP*REFRESH_W+:REFRESH_W]
          ));

          // corner cases reached
          c_xoff_meets_take :
          cover property (@(posedge clk) disable iff (!checking)
              pfc_pending[GROUP] && pfc_ready[port] && pfc_xoff_next[GROUP] != pfc_xoff[GROUP]);

          c_expire_while_stalled :
          cover property (@(posedge clk) disable iff (!checking)
              pfc_xoff[GROUP] && timer == 1 && pfc_pending[GROUP] && !pfc_ready[port]);

          c_expire_meets_take :
          cover property (@(posedge clk) disable iff (!checking)
              pfc_xoff[GROUP] && timer == 1 && pfc_pending[GROUP] && pfc_ready[port]);

          c_leave_ineligible :
          cover property (@(posedge clk) disable iff (!checking) pfc_xoff[GROUP] && !eligible);
        end
      end
    end
  endgenerate

  bv_pwr_checker #(
      .GROUPS(NUM_GROUPS),
      .WIDTH (2)
  ) u_pwr_state_checker (
      .clk(clk),
      .rst_n(rst_n),
      .gate_en(state_gate_en),
      .update(state_update),
      .state(state_flops)
  );

  bv_pwr_checker #(
      .GROUPS(NUM_GROUPS),
      .WIDTH (REFRESH_W)
  ) u_pwr_timer_checker (
      .clk(clk),
      .rst_n(rst_n),
      .gate_en(timer_gate_en),
      .update(timer_update),
      .state(pfc_refresh_timer)
  );

endmodule

bind bv_pfc bv_pfc_checker #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_PRIOS(NUM_PRIOS),
    .NUM_CELLS(NUM_CELLS)
) u_bv_pfc_checker (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_shared_size(cfg_shared_size),
    .cfg_gsel(cfg_gsel),
    .cfg_gprof_alpha(cfg_gprof_alpha),
    .cfg_gprof_lossless(cfg_gprof_lossless),
    .cfg_gprof_xon_offset(cfg_gprof_xon_offset),
    .cfg_pfc_en(cfg_pfc_en),
    .cfg_pfc_quanta(cfg_pfc_quanta),
    .acct_g_sh_use(acct_g_sh_use),
    .acct_g_hr_use(acct_g_hr_use),
    .acct_in_sh_use(acct_in_sh_use),
    .pfc_valid(pfc_valid),
    .pfc_ready(pfc_ready),
    .pfc_class_en(pfc_class_en),
    .pfc_quanta(pfc_quanta),
    .pfc_xoff(pfc_xoff),
    .pfc_xoff_next(pfc_xoff_next),
    .pfc_pending(pfc_pending),
    .pfc_refresh_timer(pfc_refresh_timer),
    .state_gate_en(state_gate_en),
    .timer_gate_en(timer_gate_en)
);
