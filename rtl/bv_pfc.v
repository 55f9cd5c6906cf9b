module bv_pfc #(
    parameter NUM_PORTS = 4,
    parameter NUM_PRIOS = 8,
    parameter NUM_CELLS = 16384
) (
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
    pfc_valid,
    pfc_ready,
    pfc_class_en,
    pfc_quanta,
    pfc_xoff
);

  `include "bv_defs.vh"
  `include "bv_widths.vh"

  localparam NUM_ALPHA = 1 << ALPHA_W;
  localparam [REFRESH_W-1:0] REFRESH_LAST = {{(REFRESH_W - 1) {1'b0}}, 1'b1};

  input clk;
  input rst_n;
  input pwr_force;
  input [CNT_W-1:0] cfg_shared_size;
  input [NUM_GROUPS*PROF_SEL_W-1:0] cfg_gsel;
  input [NUM_GPROF*ALPHA_W-1:0] cfg_gprof_alpha;
  input [NUM_GPROF-1:0] cfg_gprof_lossless;
  input [NUM_GPROF*CNT_W-1:0] cfg_gprof_xon_offset;
  input [NUM_PORTS-1:0] cfg_pfc_en;
  input [NUM_PORTS*QUANTA_W-1:0] cfg_pfc_quanta;
  input [NUM_PORTS*REFRESH_W-1:0] cfg_pfc_refresh;
  input [NUM_GROUPS*CNT_W-1:0] acct_g_sh_use;
  input [NUM_GROUPS*CNT_W-1:0] acct_g_hr_use;
  input [CNT_W-1:0] acct_in_sh_use;
  output [NUM_PORTS-1:0] pfc_valid;
  input [NUM_PORTS-1:0] pfc_ready;
  output [NUM_PORTS*PFC_CLASSES-1:0] pfc_class_en;
  output [NUM_PORTS*PFC_CLASSES*QUANTA_W-1:0] pfc_quanta;
  output [NUM_GROUPS-1:0] pfc_xoff;

  wire [NUM_GROUPS-1:0] pfc_pending;
  wire [NUM_GROUPS-1:0] pfc_xoff_next;
  wire [NUM_GROUPS-1:0] state_gate_en;
  wire [NUM_GROUPS-1:0] timer_gate_en;
  // read by the bound checker only
  wire [NUM_GROUPS*REFRESH_W-1:0] pfc_refresh_timer;

  wire force_on;

  assign force_on = pwr_force;

  // free shared pool
  wire [  CNT_W:0] shared_diff;
  wire [CNT_W-1:0] shared_free;

  assign shared_diff = {1'b0, cfg_shared_size} - {1'b0, acct_in_sh_use};
  assign shared_free = shared_diff[CNT_W] ? {CNT_W{1'b0}} : shared_diff[CNT_W-1:0];

  // threshold per alpha code
  wire [NUM_ALPHA*CNT_W-1:0] alpha_threshold;

  genvar code;
  generate
    for (code = 0; code < NUM_ALPHA; code = code + 1) begin : g_alpha
      if (code < ALPHA_ONE) begin : g_right
        localparam RIGHT_SHIFT = ALPHA_ONE - code;
        assign alpha_threshold[code*CNT_W+:CNT_W] = shared_free >> RIGHT_SHIFT;
      end else if (code == ALPHA_ONE) begin : g_unity
        assign alpha_threshold[code*CNT_W+:CNT_W] = shared_free;
      end else begin : g_left
        localparam LEFT_SHIFT = code - ALPHA_ONE;
        wire overflow;
        assign overflow = |shared_free[CNT_W-1-:LEFT_SHIFT];
        assign alpha_threshold[code*CNT_W+:CNT_W] =
            overflow ? {CNT_W{1'b1}} : shared_free << LEFT_SHIFT;
      end
    end
  endgenerate

  // threshold and xon level per profile
  wire [NUM_GPROF*CNT_W-1:0] profile_threshold;
  wire [NUM_GPROF*CNT_W-1:0] profile_xon_level;

  genvar profile;
  generate
    for (profile = 0; profile < NUM_GPROF; profile = profile + 1) begin : g_profile
      wire [ALPHA_W-1:0] alpha;
      wire [CNT_W-1:0] threshold;
      wire [CNT_W:0] xon_diff;

      assign alpha = cfg_gprof_alpha[profile*ALPHA_W+:ALPHA_W];
      assign threshold = alpha_threshold[alpha*CNT_W+:CNT_W];
      assign xon_diff = {1'b0, threshold} - {1'b0, cfg_gprof_xon_offset[profile*CNT_W+:CNT_W]};

      assign profile_threshold[profile*CNT_W+:CNT_W] = threshold;
      assign profile_xon_level[profile*CNT_W+:CNT_W] =
          xon_diff[CNT_W] ? {CNT_W{1'b0}} : xon_diff[CNT_W-1:0];
    end
  endgenerate

  // per group state
  genvar port;
  genvar prio;
  genvar entry;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
      for (prio = 0; prio < NUM_PRIOS; prio = prio + 1) begin : g_prio
        localparam GROUP = port * NUM_PRIOS + prio;

        wire [PROF_SEL_W-1:0] group_profile;
        wire eligible;
        wire [CNT_W-1:0] shared_use;
        wire [CNT_W-1:0] hdrm_use;
        wire [NUM_GPROF-1:0] profile_hit;
        reg [CNT_W-1:0] threshold;
        reg [CNT_W-1:0] xon_level;
        integer index;
        wire shared_empty;
        wire hdrm_empty;
        wire xoff_set;
        wire xoff_clear;
        wire take;
        wire expire;
        wire state_gclk;
        wire timer_gclk;
        reg xoff_state;
        reg pending;
        wire timer_load;
        reg [REFRESH_W-1:0] timer;

        // profile and eligibility
        assign group_profile = cfg_gsel[GROUP*PROF_SEL_W+:PROF_SEL_W];
        assign eligible = cfg_gprof_lossless[group_profile] & cfg_pfc_en[port];

        for (entry = 0; entry < NUM_GPROF; entry = entry + 1) begin : g_entry
          localparam [PROF_SEL_W-1:0] ENTRY = entry;
          assign profile_hit[entry] = (group_profile == ENTRY);
        end

        // levels of the profile
        // written as and-or because Yosys maps an indexed part-select to a larger mux tree
        always @(*) begin
          threshold = {CNT_W{1'b0}};
          xon_level = {CNT_W{1'b0}};
          for (index = 0; index < NUM_GPROF; index = index + 1) begin
            threshold = threshold |
                ({CNT_W{profile_hit[index]}} & profile_threshold[index*CNT_W+:CNT_W]);
            xon_level = xon_level |
                ({CNT_W{profile_hit[index]}} & profile_xon_level[index*CNT_W+:CNT_W]);
          end
        end

        // set and clear
        assign shared_use = acct_g_sh_use[GROUP*CNT_W+:CNT_W];
        assign hdrm_use = acct_g_hr_use[GROUP*CNT_W+:CNT_W];
        assign shared_empty = (shared_use == {CNT_W{1'b0}});
        assign hdrm_empty = (hdrm_use == {CNT_W{1'b0}});

        assign xoff_set = !hdrm_empty | (!shared_empty & (shared_use >= threshold));
        assign xoff_clear = hdrm_empty & (shared_empty | (shared_use < xon_level));
        assign pfc_xoff_next[GROUP] = eligible & (xoff_set | (xoff_state & !xoff_clear));

        // pending implies the port is valid
        assign take = pending & pfc_ready[port];
        assign expire = xoff_state & (timer == REFRESH_LAST) & !take;

        // An eligible group that holds cells can cross its threshold in any
        // cycle, because the free pool moves with the traffic of every group.
        assign state_gate_en[GROUP] = force_on || xoff_state ||
            (eligible && !(shared_empty && hdrm_empty)) || take;

        bv_clk_gate u_state_gate (
            .clk    (clk),
            .en     (state_gate_en[GROUP]),
            .test_en(1'b0),
            .gclk   (state_gclk)
        );

        // state and pending
        always @(posedge state_gclk or negedge rst_n) begin
          if (!rst_n) begin
            xoff_state <= 1'b0;
            pending <= 1'b0;
          end else begin
            xoff_state <= pfc_xoff_next[GROUP];
            pending <= (pending & !take) | (pfc_xoff_next[GROUP] ^ xoff_state) | expire;
          end
        end

        assign pfc_xoff[GROUP] = xoff_state;
        assign pfc_pending[GROUP] = pending;

        // refresh timer, clocked only to reload or count down, so a timer at
        // zero waits for its take without a clock
        assign timer_load = xoff_state && (take || (timer != {REFRESH_W{1'b0}}));
        assign timer_gate_en[GROUP] = force_on || timer_load;

        bv_clk_gate u_timer_gate (
            .clk    (clk),
            .en     (timer_gate_en[GROUP]),
            .test_en(1'b0),
            .gclk   (timer_gclk)
        );

        always @(posedge timer_gclk or negedge rst_n) begin
          if (!rst_n) begin
            timer <= {REFRESH_W{1'b0}};
          end else if (timer_load) begin
            timer <= take ? cfg_pfc_refresh[port*REFRESH_W+:REFRESH_W] : timer - 1'b1;
          end
        end

        assign pfc_refresh_timer[GROUP*REFRESH_W+:REFRESH_W] = timer;
      end
    end
  endgenerate

  // request streams
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_stream
      assign pfc_valid[port] = |pfc_pending[port*NUM_PRIOS+:NUM_PRIOS];

      for (prio = 0; prio < PFC_CLASSES; prio = prio + 1) begin : g_class
        localparam CLASS = port * PFC_CLASSES + prio;

        if (prio < NUM_PRIOS) begin : g_used
          localparam GROUP = port * NUM_PRIOS + prio;

          assign pfc_class_en[CLASS] = pfc_pending[GROUP];
          assign pfc_quanta[CLASS*QUANTA_W+:QUANTA_W] =
              (pfc_pending[GROUP] & pfc_xoff[GROUP]) ?
              cfg_pfc_quanta[port*QUANTA_W+:QUANTA_W] : {QUANTA_W{1'b0}};
        end else begin : g_unused
          assign pfc_class_en[CLASS] = 1'b0;
          assign pfc_quanta[CLASS*QUANTA_W+:QUANTA_W] = {QUANTA_W{1'b0}};
        end
      end
    end
  endgenerate

endmodule
