module bv_csr_cfg (
    clk,
    rst_n,
    wr_en,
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
  input wr_en;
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
  reg [CNT_W-1:0] shared_size;
  reg [CNT_W-1:0] hdrm_size;
  reg [EWMA_WEIGHT_W-1:0] ewma_weight;
  reg [NUM_GPROF*CNT_W-1:0] gprof_reserve;
  reg [NUM_GPROF*CNT_W-1:0] gprof_hdrm_limit;
  reg [NUM_GPROF*CNT_W-1:0] gprof_xon_offset;
  reg [NUM_GPROF*ALPHA_W-1:0] gprof_alpha;
  reg [NUM_GPROF-1:0] gprof_lossless;
  reg [NUM_QPROF*CNT_W-1:0] qprof_reserve;
  reg [NUM_QPROF*ALPHA_W-1:0] qprof_alpha;
  reg [NUM_QPROF-1:0] qprof_ecn_en;
  reg [NUM_QPROF-1:0] qprof_ewma_en;
  reg [NUM_QPROF*CURVE_SEL_W-1:0] qprof_curve;
  reg [NUM_GROUPS*PROF_SEL_W-1:0] gsel;
  reg [NUM_QUEUES*PROF_SEL_W-1:0] qsel;
  reg [NUM_CURVES*NUM_K*CNT_W-1:0] curve_k;
  reg [NUM_CURVES*NUM_SEGS*PROB_W-1:0] curve_p;
  reg [NUM_CURVES*NUM_SEGS*SLOPE_W-1:0] curve_slope;
  reg [NUM_PORTS-1:0] pfc_en;
  reg [NUM_PORTS*QUANTA_W-1:0] pfc_quanta;
  reg [NUM_PORTS*REFRESH_W-1:0] pfc_refresh;

  // written word, the addressed register with the strobed bytes replaced
  wire [APB_DATA_W-1:0] wr_word;

  assign wr_word = (rd_data & ~wr_mask) | (wr_data & wr_mask);

  // pool sizes and weight
  wire wr_shared_size;
  wire wr_hdrm_size;
  wire wr_ewma_weight;

  assign wr_shared_size = wr_en && sel_global && (field == REG_SHARED_POOL_SIZE[FIELD_W-1:0]);
  assign wr_hdrm_size   = wr_en && sel_global && (field == REG_HDRM_POOL_SIZE[FIELD_W-1:0]);
  assign wr_ewma_weight = wr_en && sel_global && (field == REG_EWMA_WEIGHT[FIELD_W-1:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shared_size <= CELLS_RESET;
    end else if (wr_shared_size) begin
      shared_size <= wr_word[CNT_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdrm_size <= {CNT_W{1'b0}};
    end else if (wr_hdrm_size) begin
      hdrm_size <= wr_word[CNT_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ewma_weight <= {EWMA_WEIGHT_W{1'b0}};
    end else if (wr_ewma_weight) begin
      ewma_weight <= wr_word[EWMA_WEIGHT_W-1:0];
    end
  end

  // group and queue profiles
  genvar profile;
  generate
    for (profile = 0; profile < NUM_GPROF; profile = profile + 1) begin : g_gprof
      wire wr_entry;

      assign wr_entry = wr_en && sel_gprof && (entry == profile);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          gprof_reserve[profile*CNT_W+:CNT_W] <= {CNT_W{1'b0}};
        end else if (wr_entry && (field == GPROF_RESERVE[FIELD_W-1:0])) begin
          gprof_reserve[profile*CNT_W+:CNT_W] <= wr_word[CNT_W-1:0];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          gprof_alpha[profile*ALPHA_W+:ALPHA_W] <= ALPHA_ONE;
          gprof_lossless[profile] <= 1'b0;
        end else if (wr_entry && (field == GPROF_CTRL[FIELD_W-1:0])) begin
          gprof_alpha[profile*ALPHA_W+:ALPHA_W] <= wr_word[PROF_ALPHA_LSB+:ALPHA_W];
          gprof_lossless[profile] <= wr_word[GPROF_LOSSLESS_BIT];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          gprof_hdrm_limit[profile*CNT_W+:CNT_W] <= {CNT_W{1'b0}};
        end else if (wr_entry && (field == GPROF_HDRM_LIMIT[FIELD_W-1:0])) begin
          gprof_hdrm_limit[profile*CNT_W+:CNT_W] <= wr_word[CNT_W-1:0];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          gprof_xon_offset[profile*CNT_W+:CNT_W] <= {CNT_W{1'b0}};
        end else if (wr_entry && (field == GPROF_XON_OFFSET[FIELD_W-1:0])) begin
          gprof_xon_offset[profile*CNT_W+:CNT_W] <= wr_word[CNT_W-1:0];
        end
      end
    end

    for (profile = 0; profile < NUM_QPROF; profile = profile + 1) begin : g_qprof
      wire wr_entry;

      assign wr_entry = wr_en && sel_qprof && (entry == profile);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          qprof_reserve[profile*CNT_W+:CNT_W] <= {CNT_W{1'b0}};
        end else if (wr_entry && (field == QPROF_RESERVE[FIELD_W-1:0])) begin
          qprof_reserve[profile*CNT_W+:CNT_W] <= wr_word[CNT_W-1:0];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          qprof_alpha[profile*ALPHA_W+:ALPHA_W] <= ALPHA_ONE;
          qprof_ecn_en[profile] <= 1'b0;
          qprof_ewma_en[profile] <= 1'b0;
          qprof_curve[profile*CURVE_SEL_W+:CURVE_SEL_W] <= {CURVE_SEL_W{1'b0}};
        end else if (wr_entry && (field == QPROF_CTRL[FIELD_W-1:0])) begin
          qprof_alpha[profile*ALPHA_W+:ALPHA_W] <= wr_word[PROF_ALPHA_LSB+:ALPHA_W];
          qprof_ecn_en[profile] <= wr_word[QPROF_ECN_EN_BIT];
          qprof_ewma_en[profile] <= wr_word[QPROF_EWMA_EN_BIT];
          qprof_curve[profile*CURVE_SEL_W+:CURVE_SEL_W] <= wr_word[QPROF_CURVE_LSB+:CURVE_SEL_W];
        end
      end
    end
  endgenerate

  // curves
  genvar curve;
  genvar point;
  generate
    for (curve = 0; curve < NUM_CURVES; curve = curve + 1) begin : g_curve
      wire wr_entry;

      assign wr_entry = wr_en && sel_curve && (entry == curve);

      for (point = 0; point < NUM_K; point = point + 1) begin : g_k
        localparam [31:0] K_OFFSET = K0_OFFSET + 4 * point;
        localparam [FIELD_W-1:0] K_FIELD = K_OFFSET[FIELD_W-1:0];
        localparam SLOT = curve * NUM_K + point;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            curve_k[SLOT*CNT_W+:CNT_W] <= {CNT_W{1'b0}};
          end else if (wr_entry && (field == K_FIELD)) begin
            curve_k[SLOT*CNT_W+:CNT_W] <= wr_word[CNT_W-1:0];
          end
        end
      end

      for (point = 0; point < NUM_SEGS; point = point + 1) begin : g_seg
        localparam [31:0] P_OFFSET = P0_OFFSET + 4 * point;
        localparam [31:0] SLOPE_OFFSET = SLOPE0_OFFSET + 4 * point;
        localparam [FIELD_W-1:0] P_FIELD = P_OFFSET[FIELD_W-1:0];
        localparam [FIELD_W-1:0] SLOPE_FIELD = SLOPE_OFFSET[FIELD_W-1:0];
        localparam SLOT = curve * NUM_SEGS + point;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            curve_p[SLOT*PROB_W+:PROB_W] <= {PROB_W{1'b0}};
          end else if (wr_entry && (field == P_FIELD)) begin
            curve_p[SLOT*PROB_W+:PROB_W] <= wr_word[PROB_W-1:0];
          end
        end

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            curve_slope[SLOT*SLOPE_W+:SLOPE_W] <= {SLOPE_W{1'b0}};
          end else if (wr_entry && (field == SLOPE_FIELD)) begin
            curve_slope[SLOT*SLOPE_W+:SLOPE_W] <= {
              wr_word[SLOPE_TERM1_LSB+:SLOPE_TERM_W], wr_word[SLOPE_TERM_W-1:0]
            };
          end
        end
      end
    end
  endgenerate

  // profile selects and pfc, one register per port
  genvar port;
  genvar prio;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
      wire wr_gsel;
      wire wr_qsel;
      wire wr_pfc;

      assign wr_gsel = wr_en && sel_gsel && (entry == port);
      assign wr_qsel = wr_en && sel_qsel && (entry == port);
      assign wr_pfc  = wr_en && sel_pfc && (entry == port);

      for (prio = 0; prio < NUM_PRIOS; prio = prio + 1) begin : g_prio
        localparam INDEX = port * NUM_PRIOS + prio;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            gsel[INDEX*PROF_SEL_W+:PROF_SEL_W] <= {PROF_SEL_W{1'b0}};
          end else if (wr_gsel) begin
            gsel[INDEX*PROF_SEL_W+:PROF_SEL_W] <= wr_word[SEL_FIELD_STRIDE*prio+:PROF_SEL_W];
          end
        end

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            qsel[INDEX*PROF_SEL_W+:PROF_SEL_W] <= {PROF_SEL_W{1'b0}};
          end else if (wr_qsel) begin
            qsel[INDEX*PROF_SEL_W+:PROF_SEL_W] <= wr_word[SEL_FIELD_STRIDE*prio+:PROF_SEL_W];
          end
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pfc_en[port] <= 1'b0;
        end else if (wr_pfc && (field == PFC_CTRL[FIELD_W-1:0])) begin
          pfc_en[port] <= wr_word[PFC_ENABLE_BIT];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pfc_quanta[port*QUANTA_W+:QUANTA_W] <= QUANTA_RESET;
        end else if (wr_pfc && (field == PFC_QUANTA[FIELD_W-1:0])) begin
          pfc_quanta[port*QUANTA_W+:QUANTA_W] <= wr_word[QUANTA_W-1:0];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pfc_refresh[port*REFRESH_W+:REFRESH_W] <= {REFRESH_W{1'b0}};
        end else if (wr_pfc && (field == PFC_REFRESH[FIELD_W-1:0])) begin
          pfc_refresh[port*REFRESH_W+:REFRESH_W] <= wr_word[REFRESH_W-1:0];
        end
      end
    end
  endgenerate

  // active set
  always @(posedge clk or negedge rst_n) begin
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

  always @(posedge clk or negedge rst_n) begin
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

  always @(posedge clk or negedge rst_n) begin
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

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_gsel <= {(NUM_GROUPS * PROF_SEL_W) {1'b0}};
      cfg_qsel <= {(NUM_QUEUES * PROF_SEL_W) {1'b0}};
    end else if (commit_en) begin
      cfg_gsel <= gsel;
      cfg_qsel <= qsel;
    end
  end

  always @(posedge clk or negedge rst_n) begin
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

  always @(posedge clk or negedge rst_n) begin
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
