module bv_csr_cfg (
    clk,
    rst_n,
    force_on,
    wr_gate_en,
    wr_en,
    commit_gate_en,
    commit_en,
    sel_global,
    sel_gprof,
    sel_qprof,
    sel_curve,
    sel_gsel,
    sel_qsel,
    sel_pfc,
    entry,
    field,
    wr_data,
    wr_mask,
    rd_data,
    cfg_shared_size,
    cfg_hdrm_size,
    cfg_ewma_weight,
    cfg_gprof_reserve,
    cfg_gprof_hdrm_limit,
    cfg_gprof_xon_offset,
    cfg_gprof_alpha,
    cfg_gprof_lossless,
    cfg_qprof_reserve,
    cfg_qprof_alpha,
    cfg_qprof_ecn_en,
    cfg_qprof_ewma_en,
    cfg_qprof_curve,
    cfg_gsel,
    cfg_qsel,
    cfg_curve_k,
    cfg_curve_p,
    cfg_curve_slope,
    cfg_pfc_en,
    cfg_pfc_quanta,
    cfg_pfc_refresh
);

  parameter NUM_PORTS = 4;
  parameter NUM_PRIOS = 8;
  parameter NUM_CELLS = 16384;
  parameter ENTRY_W = 3;
  parameter FIELD_W = 8;

  `include "bv_defs.vh"
  `include "bv_widths.vh"

  localparam NUM_K = NUM_SEGS + 1;
  localparam [31:0] CELLS_VALUE = NUM_CELLS;
  localparam [CNT_W-1:0] CELLS_RESET = CELLS_VALUE[CNT_W-1:0];
  localparam [QUANTA_W-1:0] QUANTA_RESET = {QUANTA_W{1'b1}};
  localparam [EWMA_WEIGHT_W-1:0] WEIGHT_MAX = EWMA_WEIGHT_MAX;
  localparam [31:0] K0_OFFSET = {{(32 - APB_ADDR_W) {1'b0}}, CURVE_K0};
  localparam [31:0] P0_OFFSET = {{(32 - APB_ADDR_W) {1'b0}}, CURVE_P0};
  localparam [31:0] SLOPE0_OFFSET = {{(32 - APB_ADDR_W) {1'b0}}, CURVE_SLOPE0};

  input clk;
  input rst_n;
  input force_on;
  input wr_gate_en;
  input wr_en;
  input commit_gate_en;
  input commit_en;
  input sel_global;
  input sel_gprof;
  input sel_qprof;
  input sel_curve;
  input sel_gsel;
  input sel_qsel;
  input sel_pfc;
  input [ENTRY_W-1:0] entry;
  input [FIELD_W-1:0] field;
  input [APB_DATA_W-1:0] wr_data;
  input [APB_DATA_W-1:0] wr_mask;
  output [APB_DATA_W-1:0] rd_data;
  output reg [CNT_W-1:0] cfg_shared_size;
  output reg [CNT_W-1:0] cfg_hdrm_size;
  output reg [EWMA_WEIGHT_W-1:0] cfg_ewma_weight;
  output reg [NUM_GPROF*CNT_W-1:0] cfg_gprof_reserve;
  output reg [NUM_GPROF*CNT_W-1:0] cfg_gprof_hdrm_limit;
  output reg [NUM_GPROF*CNT_W-1:0] cfg_gprof_xon_offset;
  output reg [NUM_GPROF*ALPHA_W-1:0] cfg_gprof_alpha;
  output reg [NUM_GPROF-1:0] cfg_gprof_lossless;
  output reg [NUM_QPROF*CNT_W-1:0] cfg_qprof_reserve;
  output reg [NUM_QPROF*ALPHA_W-1:0] cfg_qprof_alpha;
  output reg [NUM_QPROF-1:0] cfg_qprof_ecn_en;
  output reg [NUM_QPROF-1:0] cfg_qprof_ewma_en;
  output reg [NUM_QPROF*CURVE_SEL_W-1:0] cfg_qprof_curve;
  output reg [NUM_GROUPS*PROF_SEL_W-1:0] cfg_gsel;
  output reg [NUM_QUEUES*PROF_SEL_W-1:0] cfg_qsel;
  output reg [NUM_CURVES*NUM_K*CNT_W-1:0] cfg_curve_k;
  output reg [NUM_CURVES*NUM_SEGS*PROB_W-1:0] cfg_curve_p;
  output reg [NUM_CURVES*NUM_SEGS*SLOPE_W-1:0] cfg_curve_slope;
  output reg [NUM_PORTS-1:0] cfg_pfc_en;
  output reg [NUM_PORTS*QUANTA_W-1:0] cfg_pfc_quanta;
  output reg [NUM_PORTS*REFRESH_W-1:0] cfg_pfc_refresh;

  // shadow set
  wire [CNT_W-1:0] shared_size;
  wire [CNT_W-1:0] hdrm_size;
  wire [EWMA_WEIGHT_W-1:0] ewma_weight;
  wire [NUM_GPROF*CNT_W-1:0] gprof_reserve;
  wire [NUM_GPROF*CNT_W-1:0] gprof_hdrm_limit;
  wire [NUM_GPROF*CNT_W-1:0] gprof_xon_offset;
  wire [NUM_GPROF*ALPHA_W-1:0] gprof_alpha;
  wire [NUM_GPROF-1:0] gprof_lossless;
  wire [NUM_QPROF*CNT_W-1:0] qprof_reserve;
  wire [NUM_QPROF*ALPHA_W-1:0] qprof_alpha;
  wire [NUM_QPROF-1:0] qprof_ecn_en;
  wire [NUM_QPROF-1:0] qprof_ewma_en;
  wire [NUM_QPROF*CURVE_SEL_W-1:0] qprof_curve;
  wire [NUM_GROUPS*PROF_SEL_W-1:0] gsel;
  wire [NUM_QUEUES*PROF_SEL_W-1:0] qsel;
  wire [NUM_CURVES*NUM_K*CNT_W-1:0] curve_k;
  wire [NUM_CURVES*NUM_SEGS*PROB_W-1:0] curve_p;
  wire [NUM_CURVES*NUM_SEGS*SLOPE_W-1:0] curve_slope;
  wire [NUM_PORTS-1:0] pfc_en;
  wire [NUM_PORTS*QUANTA_W-1:0] pfc_quanta;
  wire [NUM_PORTS*REFRESH_W-1:0] pfc_refresh;

  // written word, the addressed register with the strobed bytes replaced
  wire [APB_DATA_W-1:0] wr_word;

  assign wr_word = (rd_data & ~wr_mask) | (wr_data & wr_mask);

  // shadow registers, each clocked by the write decode of its own address
  wire hit_shared_size;
  wire hit_hdrm_size;
  wire hit_ewma_weight;

  assign hit_shared_size = sel_global && (field == REG_SHARED_POOL_SIZE[FIELD_W-1:0]);
  assign hit_hdrm_size   = sel_global && (field == REG_HDRM_POOL_SIZE[FIELD_W-1:0]);
  assign hit_ewma_weight = sel_global && (field == REG_EWMA_WEIGHT[FIELD_W-1:0]);

  bv_csr_reg #(
      .WIDTH(CNT_W),
      .RESET(CELLS_RESET)
  ) u_shared_size (
      .clk    (clk),
      .rst_n  (rst_n),
      .gate_en(force_on || (wr_gate_en && hit_shared_size)),
      .load   (wr_en && hit_shared_size),
      .d      (wr_word[CNT_W-1:0]),
      .q      (shared_size)
  );

  bv_csr_reg #(
      .WIDTH(CNT_W)
  ) u_hdrm_size (
      .clk    (clk),
      .rst_n  (rst_n),
      .gate_en(force_on || (wr_gate_en && hit_hdrm_size)),
      .load   (wr_en && hit_hdrm_size),
      .d      (wr_word[CNT_W-1:0]),
      .q      (hdrm_size)
  );

  bv_csr_reg #(
      .WIDTH(EWMA_WEIGHT_W)
  ) u_ewma_weight (
      .clk    (clk),
      .rst_n  (rst_n),
      .gate_en(force_on || (wr_gate_en && hit_ewma_weight)),
      .load   (wr_en && hit_ewma_weight),
      .d      (wr_word[EWMA_WEIGHT_W-1:0]),
      .q      (ewma_weight)
  );

  // group and queue profiles
  genvar profile;
  generate
    for (profile = 0; profile < NUM_GPROF; profile = profile + 1) begin : g_gprof
      wire hit_entry;
      wire hit_reserve;
      wire hit_ctrl;
      wire hit_hdrm_limit;
      wire hit_xon_offset;

      assign hit_entry = sel_gprof && (entry == profile);
      assign hit_reserve = hit_entry && (field == GPROF_RESERVE[FIELD_W-1:0]);
      assign hit_ctrl = hit_entry && (field == GPROF_CTRL[FIELD_W-1:0]);
      assign hit_hdrm_limit = hit_entry && (field == GPROF_HDRM_LIMIT[FIELD_W-1:0]);
      assign hit_xon_offset = hit_entry && (field == GPROF_XON_OFFSET[FIELD_W-1:0]);

      bv_csr_reg #(
          .WIDTH(CNT_W)
      ) u_reserve (
          .clk    (clk),
          .rst_n  (rst_n),
          .gate_en(force_on || (wr_gate_en && hit_reserve)),
          .load   (wr_en && hit_reserve),
          .d      (wr_word[CNT_W-1:0]),
          .q      (gprof_reserve[profile*CNT_W+:CNT_W])
      );

      bv_csr_reg #(
          .WIDTH(ALPHA_W + 1),
          .RESET({1'b0, ALPHA_ONE})
      ) u_ctrl (
          .clk    (clk),
          .rst_n  (rst_n),
          .gate_en(force_on || (wr_gate_en && hit_ctrl)),
          .load   (wr_en && hit_ctrl),
          .d      ({wr_word[GPROF_LOSSLESS_BIT], wr_word[PROF_ALPHA_LSB+:ALPHA_W]}),
          .q      ({gprof_lossless[profile], gprof_alpha[profile*ALPHA_W+:ALPHA_W]})
      );

      bv_csr_reg #(
          .WIDTH(CNT_W)
      ) u_hdrm_limit (
          .clk    (clk),
          .rst_n  (rst_n),
          .gate_en(force_on || (wr_gate_en && hit_hdrm_limit)),
          .load   (wr_en && hit_hdrm_limit),
          .d      (wr_word[CNT_W-1:0]),
          .q      (gprof_hdrm_limit[profile*CNT_W+:CNT_W])
      );

      bv_csr_reg #(
          .WIDTH(CNT_W)
      ) u_xon_offset (
          .clk    (clk),
          .rst_n  (rst_n),
          .gate_en(force_on || (wr_gate_en && hit_xon_offset)),
          .load   (wr_en && hit_xon_offset),
          .d      (wr_word[CNT_W-1:0]),
          .q      (gprof_xon_offset[profile*CNT_W+:CNT_W])
      );
    end

    for (profile = 0; profile < NUM_QPROF; profile = profile + 1) begin : g_qprof
      wire hit_entry;
      wire hit_reserve;
      wire hit_ctrl;

      assign hit_entry = sel_qprof && (entry == profile);
      assign hit_reserve = hit_entry && (field == QPROF_RESERVE[FIELD_W-1:0]);
      assign hit_ctrl = hit_entry && (field == QPROF_CTRL[FIELD_W-1:0]);

      bv_csr_reg #(
          .WIDTH(CNT_W)
      ) u_reserve (
          .clk    (clk),
          .rst_n  (rst_n),
          .gate_en(force_on || (wr_gate_en && hit_reserve)),
          .load   (wr_en && hit_reserve),
          .d      (wr_word[CNT_W-1:0]),
          .q      (qprof_reserve[profile*CNT_W+:CNT_W])
      );

      bv_csr_reg #(
          .WIDTH(ALPHA_W + CURVE_SEL_W + 2),
          .RESET({{(CURVE_SEL_W + 2) {1'b0}}, ALPHA_ONE})
      ) u_ctrl (
          .clk(clk),
          .rst_n(rst_n),
          .gate_en(force_on || (wr_gate_en && hit_ctrl)),
          .load(wr_en && hit_ctrl),
          .d({
            wr_word[QPROF_CURVE_LSB+:CURVE_SEL_W],
            wr_word[QPROF_EWMA_EN_BIT],
            wr_word[QPROF_ECN_EN_BIT],
            wr_word[PROF_ALPHA_LSB+:ALPHA_W]
          }),
          .q({
            qprof_curve[profile*CURVE_SEL_W+:CURVE_SEL_W],
            qprof_ewma_en[profile],
            qprof_ecn_en[profile],
            qprof_alpha[profile*ALPHA_W+:ALPHA_W]
          })
      );
    end
  endgenerate

  // curves, one register per breakpoint, probability and slope
  genvar curve;
  genvar point;
  generate
    for (curve = 0; curve < NUM_CURVES; curve = curve + 1) begin : g_curve
      wire hit_entry;

      assign hit_entry = sel_curve && (entry == curve);

      for (point = 0; point < NUM_K; point = point + 1) begin : g_k
        localparam [31:0] K_OFFSET = K0_OFFSET + 4 * point;
        localparam [FIELD_W-1:0] K_FIELD = K_OFFSET[FIELD_W-1:0];
        localparam SLOT = curve * NUM_K + point;

        wire hit_k;

        assign hit_k = hit_entry && (field == K_FIELD);

        bv_csr_reg #(
            .WIDTH(CNT_W)
        ) u_k (
            .clk    (clk),
            .rst_n  (rst_n),
            .gate_en(force_on || (wr_gate_en && hit_k)),
            .load   (wr_en && hit_k),
            .d      (wr_word[CNT_W-1:0]),
            .q      (curve_k[SLOT*CNT_W+:CNT_W])
        );
      end

      for (point = 0; point < NUM_SEGS; point = point + 1) begin : g_seg
        localparam [31:0] P_OFFSET = P0_OFFSET + 4 * point;
        localparam [31:0] SLOPE_OFFSET = SLOPE0_OFFSET + 4 * point;
        localparam [FIELD_W-1:0] P_FIELD = P_OFFSET[FIELD_W-1:0];
        localparam [FIELD_W-1:0] SLOPE_FIELD = SLOPE_OFFSET[FIELD_W-1:0];
        localparam SLOT = curve * NUM_SEGS + point;

        wire hit_p;
        wire hit_slope;

        assign hit_p = hit_entry && (field == P_FIELD);
        assign hit_slope = hit_entry && (field == SLOPE_FIELD);

        bv_csr_reg #(
            .WIDTH(PROB_W)
        ) u_p (
            .clk    (clk),
            .rst_n  (rst_n),
            .gate_en(force_on || (wr_gate_en && hit_p)),
            .load   (wr_en && hit_p),
            .d      (wr_word[PROB_W-1:0]),
            .q      (curve_p[SLOT*PROB_W+:PROB_W])
        );

        bv_csr_reg #(
            .WIDTH(SLOPE_W)
        ) u_slope (
            .clk    (clk),
            .rst_n  (rst_n),
            .gate_en(force_on || (wr_gate_en && hit_slope)),
            .load   (wr_en && hit_slope),
            .d      ({wr_word[SLOPE_TERM1_LSB+:SLOPE_TERM_W], wr_word[SLOPE_TERM_W-1:0]}),
            .q      (curve_slope[SLOT*SLOPE_W+:SLOPE_W])
        );
      end
    end
  endgenerate

  // profile selects and pfc, one register per port
  genvar port;
  genvar prio;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
      wire hit_gsel;
      wire hit_qsel;
      wire hit_pfc_ctrl;
      wire hit_pfc_quanta;
      wire hit_pfc_refresh;
      wire [NUM_PRIOS*PROF_SEL_W-1:0] sel_word;

      assign hit_gsel = sel_gsel && (entry == port);
      assign hit_qsel = sel_qsel && (entry == port);
      assign hit_pfc_ctrl = sel_pfc && (entry == port) && (field == PFC_CTRL[FIELD_W-1:0]);
      assign hit_pfc_quanta = sel_pfc && (entry == port) && (field == PFC_QUANTA[FIELD_W-1:0]);
      assign hit_pfc_refresh = sel_pfc && (entry == port) && (field == PFC_REFRESH[FIELD_W-1:0]);

      // priority fields packed at the dense index
      for (prio = 0; prio < NUM_PRIOS; prio = prio + 1) begin : g_prio
        assign sel_word[prio*PROF_SEL_W+:PROF_SEL_W] = wr_word[SEL_FIELD_STRIDE*prio+:PROF_SEL_W];
      end

      bv_csr_reg #(
          .WIDTH(NUM_PRIOS * PROF_SEL_W)
      ) u_gsel (
          .clk    (clk),
          .rst_n  (rst_n),
          .gate_en(force_on || (wr_gate_en && hit_gsel)),
          .load   (wr_en && hit_gsel),
          .d      (sel_word),
          .q      (gsel[port*NUM_PRIOS*PROF_SEL_W+:NUM_PRIOS*PROF_SEL_W])
      );

      bv_csr_reg #(
          .WIDTH(NUM_PRIOS * PROF_SEL_W)
      ) u_qsel (
          .clk    (clk),
          .rst_n  (rst_n),
          .gate_en(force_on || (wr_gate_en && hit_qsel)),
          .load   (wr_en && hit_qsel),
          .d      (sel_word),
          .q      (qsel[port*NUM_PRIOS*PROF_SEL_W+:NUM_PRIOS*PROF_SEL_W])
      );

      bv_csr_reg #(
          .WIDTH(1)
      ) u_pfc_ctrl (
          .clk    (clk),
          .rst_n  (rst_n),
          .gate_en(force_on || (wr_gate_en && hit_pfc_ctrl)),
          .load   (wr_en && hit_pfc_ctrl),
          .d      (wr_word[PFC_ENABLE_BIT]),
          .q      (pfc_en[port])
      );

      bv_csr_reg #(
          .WIDTH(QUANTA_W),
          .RESET(QUANTA_RESET)
      ) u_pfc_quanta (
          .clk    (clk),
          .rst_n  (rst_n),
          .gate_en(force_on || (wr_gate_en && hit_pfc_quanta)),
          .load   (wr_en && hit_pfc_quanta),
          .d      (wr_word[QUANTA_W-1:0]),
          .q      (pfc_quanta[port*QUANTA_W+:QUANTA_W])
      );

      bv_csr_reg #(
          .WIDTH(REFRESH_W)
      ) u_pfc_refresh (
          .clk    (clk),
          .rst_n  (rst_n),
          .gate_en(force_on || (wr_gate_en && hit_pfc_refresh)),
          .load   (wr_en && hit_pfc_refresh),
          .d      (wr_word[REFRESH_W-1:0]),
          .q      (pfc_refresh[port*REFRESH_W+:REFRESH_W])
      );
    end
  endgenerate

  // active set, clocked by the commit
  wire active_gclk;

  bv_clk_gate u_active_gate (
      .clk    (clk),
      .en     (force_on || commit_gate_en),
      .test_en(1'b0),
      .gclk   (active_gclk)
  );

  always @(posedge active_gclk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_shared_size <= CELLS_RESET;
      cfg_hdrm_size   <= {CNT_W{1'b0}};
      cfg_ewma_weight <= {EWMA_WEIGHT_W{1'b0}};
    end else if (commit_en) begin
      cfg_shared_size <= shared_size;
      cfg_hdrm_size   <= hdrm_size;
      cfg_ewma_weight <= (ewma_weight > WEIGHT_MAX) ? WEIGHT_MAX : ewma_weight;
    end
  end

  always @(posedge active_gclk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_gprof_reserve <= {(NUM_GPROF * CNT_W) {1'b0}};
      cfg_gprof_hdrm_limit <= {(NUM_GPROF * CNT_W) {1'b0}};
      cfg_gprof_xon_offset <= {(NUM_GPROF * CNT_W) {1'b0}};
      cfg_gprof_alpha <= {NUM_GPROF{ALPHA_ONE}};
      cfg_gprof_lossless <= {NUM_GPROF{1'b0}};
    end else if (commit_en) begin
      cfg_gprof_reserve <= gprof_reserve;
      cfg_gprof_hdrm_limit <= gprof_hdrm_limit;
      cfg_gprof_xon_offset <= gprof_xon_offset;
      cfg_gprof_alpha <= gprof_alpha;
      cfg_gprof_lossless <= gprof_lossless;
    end
  end

  always @(posedge active_gclk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_qprof_reserve <= {(NUM_QPROF * CNT_W) {1'b0}};
      cfg_qprof_alpha   <= {NUM_QPROF{ALPHA_ONE}};
      cfg_qprof_ecn_en  <= {NUM_QPROF{1'b0}};
      cfg_qprof_ewma_en <= {NUM_QPROF{1'b0}};
      cfg_qprof_curve   <= {(NUM_QPROF * CURVE_SEL_W) {1'b0}};
    end else if (commit_en) begin
      cfg_qprof_reserve <= qprof_reserve;
      cfg_qprof_alpha   <= qprof_alpha;
      cfg_qprof_ecn_en  <= qprof_ecn_en;
      cfg_qprof_ewma_en <= qprof_ewma_en;
      cfg_qprof_curve   <= qprof_curve;
    end
  end

  always @(posedge active_gclk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_gsel <= {(NUM_GROUPS * PROF_SEL_W) {1'b0}};
      cfg_qsel <= {(NUM_QUEUES * PROF_SEL_W) {1'b0}};
    end else if (commit_en) begin
      cfg_gsel <= gsel;
      cfg_qsel <= qsel;
    end
  end

  always @(posedge active_gclk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_curve_k <= {(NUM_CURVES * NUM_K * CNT_W) {1'b0}};
      cfg_curve_p <= {(NUM_CURVES * NUM_SEGS * PROB_W) {1'b0}};
      cfg_curve_slope <= {(NUM_CURVES * NUM_SEGS * SLOPE_W) {1'b0}};
    end else if (commit_en) begin
      cfg_curve_k <= curve_k;
      cfg_curve_p <= curve_p;
      cfg_curve_slope <= curve_slope;
    end
  end

  always @(posedge active_gclk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_pfc_en <= {NUM_PORTS{1'b0}};
      cfg_pfc_quanta <= {NUM_PORTS{QUANTA_RESET}};
      cfg_pfc_refresh <= {(NUM_PORTS * REFRESH_W) {1'b0}};
    end else if (commit_en) begin
      cfg_pfc_en <= pfc_en;
      cfg_pfc_quanta <= pfc_quanta;
      cfg_pfc_refresh <= pfc_refresh;
    end
  end

  // shadow read back
  reg [APB_DATA_W-1:0] global_word;
  reg [APB_DATA_W-1:0] gprof_word;
  reg [APB_DATA_W-1:0] qprof_word;
  reg [APB_DATA_W-1:0] curve_word;
  reg [APB_DATA_W-1:0] gsel_word;
  reg [APB_DATA_W-1:0] qsel_word;
  reg [APB_DATA_W-1:0] pfc_word;
  wire [31:0] field_value;
  wire [31:0] entry_value;
  integer slot;

  assign field_value = {{(32 - FIELD_W) {1'b0}}, field};
  assign entry_value = {{(32 - ENTRY_W) {1'b0}}, entry};

  always @(*) begin
    global_word = {APB_DATA_W{1'b0}};
    case (field)
      REG_SHARED_POOL_SIZE[FIELD_W-1:0]: global_word[CNT_W-1:0] = shared_size;
      REG_HDRM_POOL_SIZE[FIELD_W-1:0]: global_word[CNT_W-1:0] = hdrm_size;
      REG_EWMA_WEIGHT[FIELD_W-1:0]: global_word[EWMA_WEIGHT_W-1:0] = ewma_weight;
      default: global_word = {APB_DATA_W{1'b0}};
    endcase
  end

  always @(*) begin
    gprof_word = {APB_DATA_W{1'b0}};
    case (field)
      GPROF_RESERVE[FIELD_W-1:0]: gprof_word[CNT_W-1:0] = gprof_reserve[entry*CNT_W+:CNT_W];
      GPROF_CTRL[FIELD_W-1:0]: begin
        gprof_word[PROF_ALPHA_LSB+:ALPHA_W] = gprof_alpha[entry*ALPHA_W+:ALPHA_W];
        gprof_word[GPROF_LOSSLESS_BIT] = gprof_lossless[entry];
      end
      GPROF_HDRM_LIMIT[FIELD_W-1:0]: gprof_word[CNT_W-1:0] = gprof_hdrm_limit[entry*CNT_W+:CNT_W];
      GPROF_XON_OFFSET[FIELD_W-1:0]: gprof_word[CNT_W-1:0] = gprof_xon_offset[entry*CNT_W+:CNT_W];
      default: gprof_word = {APB_DATA_W{1'b0}};
    endcase
  end

  always @(*) begin
    qprof_word = {APB_DATA_W{1'b0}};
    case (field)
      QPROF_RESERVE[FIELD_W-1:0]: qprof_word[CNT_W-1:0] = qprof_reserve[entry*CNT_W+:CNT_W];
      QPROF_CTRL[FIELD_W-1:0]: begin
        qprof_word[PROF_ALPHA_LSB+:ALPHA_W] = qprof_alpha[entry*ALPHA_W+:ALPHA_W];
        qprof_word[QPROF_ECN_EN_BIT] = qprof_ecn_en[entry];
        qprof_word[QPROF_EWMA_EN_BIT] = qprof_ewma_en[entry];
        qprof_word[QPROF_CURVE_LSB+:CURVE_SEL_W] = qprof_curve[entry*CURVE_SEL_W+:CURVE_SEL_W];
      end
      default: qprof_word = {APB_DATA_W{1'b0}};
    endcase
  end

  // curve words are K0..K4, then P0..P3, then SLOPE0..SLOPE3, four bytes apart
  always @(*) begin
    curve_word = {APB_DATA_W{1'b0}};
    for (slot = 0; slot < NUM_K; slot = slot + 1) begin
      if (field_value == K0_OFFSET + 4 * slot) begin
        curve_word[CNT_W-1:0] = curve_k[(entry*NUM_K+slot)*CNT_W+:CNT_W];
      end
    end
    for (slot = 0; slot < NUM_SEGS; slot = slot + 1) begin
      if (field_value == P0_OFFSET + 4 * slot) begin
        curve_word[PROB_W-1:0] = curve_p[(entry*NUM_SEGS+slot)*PROB_W+:PROB_W];
      end
      if (field_value == SLOPE0_OFFSET + 4 * slot) begin
        curve_word[SLOPE_TERM_W-1:0] = curve_slope[(entry*NUM_SEGS+slot)*SLOPE_W+:SLOPE_TERM_W];
        curve_word[SLOPE_TERM1_LSB+:SLOPE_TERM_W] =
            curve_slope[(entry*NUM_SEGS+slot)*SLOPE_W+SLOPE_TERM_W+:SLOPE_TERM_W];
      end
    end
  end

  // priorities outside the build read as zero
  always @(*) begin
    gsel_word = {APB_DATA_W{1'b0}};
    qsel_word = {APB_DATA_W{1'b0}};
    for (slot = 0; slot < NUM_PRIOS; slot = slot + 1) begin
      gsel_word[SEL_FIELD_STRIDE*slot+:PROF_SEL_W] =
          gsel[(entry*NUM_PRIOS+slot)*PROF_SEL_W+:PROF_SEL_W];
      qsel_word[SEL_FIELD_STRIDE*slot+:PROF_SEL_W] =
          qsel[(entry*NUM_PRIOS+slot)*PROF_SEL_W+:PROF_SEL_W];
    end
  end

  always @(*) begin
    pfc_word = {APB_DATA_W{1'b0}};
    case (field)
      PFC_CTRL[FIELD_W-1:0]: begin
        for (slot = 0; slot < NUM_PORTS; slot = slot + 1) begin
          if (entry_value == slot) begin
            pfc_word[PFC_ENABLE_BIT] = pfc_en[slot];
          end
        end
      end
      PFC_QUANTA[FIELD_W-1:0]: pfc_word[QUANTA_W-1:0] = pfc_quanta[entry*QUANTA_W+:QUANTA_W];
      PFC_REFRESH[FIELD_W-1:0]: pfc_word[REFRESH_W-1:0] = pfc_refresh[entry*REFRESH_W+:REFRESH_W];
      default: pfc_word = {APB_DATA_W{1'b0}};
    endcase
  end

  assign rd_data = ({APB_DATA_W{sel_global}} & global_word)
      | ({APB_DATA_W{sel_gprof}} & gprof_word)
      | ({APB_DATA_W{sel_qprof}} & qprof_word)
      | ({APB_DATA_W{sel_curve}} & curve_word)
      | ({APB_DATA_W{sel_gsel}} & gsel_word)
      | ({APB_DATA_W{sel_qsel}} & qsel_word)
      | ({APB_DATA_W{sel_pfc}} & pfc_word);

endmodule
