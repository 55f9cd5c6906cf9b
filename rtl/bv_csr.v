module bv_csr (
    clk,
    rst_n,
    pwr_force,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    prdata,
    pready,
    pslverr,
    irq,
    stat_init_done,
    adm_hovf_valid_s3,
    adm_relerr_valid_s3,
    adm_malformed_s3,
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
    ecn_q_ewma,
    pfc_xoff,
    csr_stat_req,
    csr_stat_index,
    stat_csr_ack,
    stat_csr_data,
    cfg_shared_size,
    cfg_hdrm_size,
    cfg_ewma_weight,
    cfg_cg_force,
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
    cfg_pfc_refresh,
    csr_commit
);

  parameter NUM_PORTS = 4;
  parameter NUM_PRIOS = 8;
  parameter NUM_CELLS = 16384;

  `include "bv_defs.vh"
  `include "bv_widths.vh"

  localparam ENTRY_W = 3;
  localparam FIELD_W = 8;
  localparam INDEX_W = PORT_W + PRIO_W;
  localparam STRB_W = APB_DATA_W / 8;
  localparam EVENT_W = 8;

  // build register
  localparam [31:0] PORTS_VALUE = NUM_PORTS;
  localparam [31:0] PRIOS_VALUE = NUM_PRIOS;
  localparam [31:0] CNT_W_VALUE = CNT_W;
  localparam [31:0] CELLS_VALUE = NUM_CELLS >> 8;
  localparam [3:0] BUILD_PORTS = PORTS_VALUE[3:0];
  localparam [3:0] BUILD_PRIOS = PRIOS_VALUE[3:0];
  localparam [4:0] BUILD_CNT_W = CNT_W_VALUE[4:0];
  localparam [15:0] BUILD_CELLS = CELLS_VALUE[15:0];

  // access states
  localparam [1:0] APB_IDLE = 2'd0;
  localparam [1:0] APB_ACCESS = 2'd1;
  localparam [1:0] APB_STAT = 2'd2;

  input clk;
  input rst_n;
  input pwr_force;
  input psel;
  input penable;
  input pwrite;
  input [APB_ADDR_W-1:0] paddr;
  input [APB_DATA_W-1:0] pwdata;
  input [STRB_W-1:0] pstrb;
  output [APB_DATA_W-1:0] prdata;
  output pready;
  output pslverr;
  output irq;
  input stat_init_done;
  input [1:0] adm_hovf_valid_s3;
  input [1:0] adm_relerr_valid_s3;
  input [3:0] adm_malformed_s3;
  input [NUM_GROUPS*CNT_W-1:0] acct_g_res_use;
  input [NUM_GROUPS*CNT_W-1:0] acct_g_sh_use;
  input [NUM_GROUPS*CNT_W-1:0] acct_g_hr_use;
  input [NUM_QUEUES*CNT_W-1:0] acct_q_res_use;
  input [NUM_QUEUES*CNT_W-1:0] acct_q_sh_use;
  input [NUM_PORTS*CNT_W-1:0] acct_in_total;
  input [NUM_PORTS*CNT_W-1:0] acct_out_total;
  input [CNT_W-1:0] acct_in_sh_use;
  input [CNT_W-1:0] acct_out_sh_use;
  input [CNT_W-1:0] acct_hr_use;
  input [NUM_QUEUES*EWMA_W-1:0] ecn_q_ewma;
  input [NUM_GROUPS-1:0] pfc_xoff;
  output reg csr_stat_req;
  output reg [STAT_IDX_W-1:0] csr_stat_index;
  input stat_csr_ack;
  input [STAT_W-1:0] stat_csr_data;
  output [CNT_W-1:0] cfg_shared_size;
  output [CNT_W-1:0] cfg_hdrm_size;
  output [EWMA_WEIGHT_W-1:0] cfg_ewma_weight;
  output cfg_cg_force;
  output [NUM_GPROF*CNT_W-1:0] cfg_gprof_reserve;
  output [NUM_GPROF*CNT_W-1:0] cfg_gprof_hdrm_limit;
  output [NUM_GPROF*CNT_W-1:0] cfg_gprof_xon_offset;
  output [NUM_GPROF*ALPHA_W-1:0] cfg_gprof_alpha;
  output [NUM_GPROF-1:0] cfg_gprof_lossless;
  output [NUM_QPROF*CNT_W-1:0] cfg_qprof_reserve;
  output [NUM_QPROF*ALPHA_W-1:0] cfg_qprof_alpha;
  output [NUM_QPROF-1:0] cfg_qprof_ecn_en;
  output [NUM_QPROF-1:0] cfg_qprof_ewma_en;
  output [NUM_QPROF*CURVE_SEL_W-1:0] cfg_qprof_curve;
  output [NUM_GROUPS*PROF_SEL_W-1:0] cfg_gsel;
  output [NUM_QUEUES*PROF_SEL_W-1:0] cfg_qsel;
  output [NUM_CURVES*(NUM_SEGS+1)*CNT_W-1:0] cfg_curve_k;
  output [NUM_CURVES*NUM_SEGS*PROB_W-1:0] cfg_curve_p;
  output [NUM_CURVES*NUM_SEGS*SLOPE_W-1:0] cfg_curve_slope;
  output [NUM_PORTS-1:0] cfg_pfc_en;
  output [NUM_PORTS*QUANTA_W-1:0] cfg_pfc_quanta;
  output [NUM_PORTS*REFRESH_W-1:0] cfg_pfc_refresh;
  output reg csr_commit;

  // address decode
  wire dec_err;
  wire dec_global;
  wire dec_gprof;
  wire dec_qprof;
  wire dec_curve;
  wire dec_gsel;
  wire dec_qsel;
  wire dec_pfc;
  wire dec_gcnt;
  wire dec_qcnt;
  wire dec_total;
  wire dec_pool_use;
  wire dec_stat;
  wire [ENTRY_W-1:0] dec_entry;
  wire [FIELD_W-1:0] dec_field;
  wire [INDEX_W-1:0] dec_index;
  wire [STAT_IDX_W-1:0] dec_stat_index;

  bv_csr_decode #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PRIOS(NUM_PRIOS),
      .NUM_CELLS(NUM_CELLS),
      .ENTRY_W  (ENTRY_W),
      .FIELD_W  (FIELD_W),
      .INDEX_W  (INDEX_W)
  ) u_decode (
      .paddr         (paddr),
      .pwrite        (pwrite),
      .dec_err       (dec_err),
      .dec_global    (dec_global),
      .dec_gprof     (dec_gprof),
      .dec_qprof     (dec_qprof),
      .dec_curve     (dec_curve),
      .dec_gsel      (dec_gsel),
      .dec_qsel      (dec_qsel),
      .dec_pfc       (dec_pfc),
      .dec_gcnt      (dec_gcnt),
      .dec_qcnt      (dec_qcnt),
      .dec_total     (dec_total),
      .dec_pool_use  (dec_pool_use),
      .dec_stat      (dec_stat),
      .dec_entry     (dec_entry),
      .dec_field     (dec_field),
      .dec_index     (dec_index),
      .dec_stat_index(dec_stat_index)
  );

  wire force_on;

  assign force_on = pwr_force;

  // access sequencing
  reg [1:0] apb_state;
  wire capture;
  wire stat_read;
  wire complete;

  assign capture = (apb_state == APB_IDLE) && psel && stat_init_done;
  assign stat_read = dec_stat && !dec_err && !pwrite;
  assign pready = psel && penable
      && ((apb_state == APB_ACCESS) || ((apb_state == APB_STAT) && stat_csr_ack));
  assign complete = pready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_state <= APB_IDLE;
    end else if (capture || complete) begin
      if (capture) begin
        apb_state <= stat_read ? APB_STAT : APB_ACCESS;
      end else begin
        apb_state <= APB_IDLE;
      end
    end
  end

  // captured access and statistics request
  wire access_gclk;

  bv_clk_gate u_access_gate (
      .clk    (clk),
      .en     (force_on || capture || stat_csr_ack),
      .test_en(1'b0),
      .gclk   (access_gclk)
  );

  reg acc_write;
  reg acc_err;
  reg [APB_DATA_W-1:0] acc_wdata;
  reg [STRB_W-1:0] acc_strb;
  reg acc_global;
  reg acc_gprof;
  reg acc_qprof;
  reg acc_curve;
  reg acc_gsel;
  reg acc_qsel;
  reg acc_pfc;
  reg acc_gcnt;
  reg acc_qcnt;
  reg acc_total;
  reg acc_pool_use;
  reg [ENTRY_W-1:0] acc_entry;
  reg [FIELD_W-1:0] acc_field;
  reg [INDEX_W-1:0] acc_index;

  always @(posedge access_gclk or negedge rst_n) begin
    if (!rst_n) begin
      acc_write <= 1'b0;
      acc_err <= 1'b0;
      acc_wdata <= {APB_DATA_W{1'b0}};
      acc_strb <= {STRB_W{1'b0}};
      acc_global <= 1'b0;
      acc_gprof <= 1'b0;
      acc_qprof <= 1'b0;
      acc_curve <= 1'b0;
      acc_gsel <= 1'b0;
      acc_qsel <= 1'b0;
      acc_pfc <= 1'b0;
      acc_gcnt <= 1'b0;
      acc_qcnt <= 1'b0;
      acc_total <= 1'b0;
      acc_pool_use <= 1'b0;
      acc_entry <= {ENTRY_W{1'b0}};
      acc_field <= {FIELD_W{1'b0}};
      acc_index <= {INDEX_W{1'b0}};
    end else if (capture) begin
      acc_write <= pwrite;
      acc_err <= dec_err;
      acc_wdata <= pwdata;
      acc_strb <= pstrb;
      acc_global <= dec_global;
      acc_gprof <= dec_gprof;
      acc_qprof <= dec_qprof;
      acc_curve <= dec_curve;
      acc_gsel <= dec_gsel;
      acc_qsel <= dec_qsel;
      acc_pfc <= dec_pfc;
      acc_gcnt <= dec_gcnt;
      acc_qcnt <= dec_qcnt;
      acc_total <= dec_total;
      acc_pool_use <= dec_pool_use;
      acc_entry <= dec_entry;
      acc_field <= dec_field;
      acc_index <= dec_index;
    end
  end

  wire [APB_DATA_W-1:0] wr_mask;
  wire wr_done;
  wire rd_done;

  genvar lane;
  generate
    for (lane = 0; lane < STRB_W; lane = lane + 1) begin : g_strb
      assign wr_mask[8*lane+:8] = {8{acc_strb[lane]}};
    end
  endgenerate

  assign wr_done = complete && acc_write && !acc_err;
  assign rd_done = complete && !acc_write && !acc_err;

  // the same without the handshake, as clock enables from registers
  wire wr_gate_en;
  wire rd_gate_en;

  assign wr_gate_en = (apb_state == APB_ACCESS) && acc_write && !acc_err;
  assign rd_gate_en = (apb_state == APB_ACCESS) && !acc_write && !acc_err;

  // statistics request
  always @(posedge access_gclk or negedge rst_n) begin
    if (!rst_n) begin
      csr_stat_req <= 1'b0;
    end else if ((capture && stat_read) || stat_csr_ack) begin
      csr_stat_req <= capture && stat_read;
    end
  end

  always @(posedge access_gclk or negedge rst_n) begin
    if (!rst_n) begin
      csr_stat_index <= {STAT_IDX_W{1'b0}};
    end else if (capture && stat_read) begin
      csr_stat_index <= dec_stat_index;
    end
  end

  // global register selects
  wire sel_commit;
  wire sel_ctrl;
  wire sel_irq_status;
  wire sel_irq_enable;
  wire sel_hovf_count;
  wire sel_relerr_count;
  wire sel_malformed_count;

  assign sel_commit = acc_global && (acc_field == REG_COMMIT[FIELD_W-1:0]);
  assign sel_ctrl = acc_global && (acc_field == REG_CTRL[FIELD_W-1:0]);
  assign sel_irq_status = acc_global && (acc_field == REG_IRQ_STATUS[FIELD_W-1:0]);
  assign sel_irq_enable = acc_global && (acc_field == REG_IRQ_ENABLE[FIELD_W-1:0]);
  assign sel_hovf_count = acc_global && (acc_field == REG_HDRM_OVF_COUNT[FIELD_W-1:0]);
  assign sel_relerr_count = acc_global && (acc_field == REG_REL_ERR_COUNT[FIELD_W-1:0]);
  assign sel_malformed_count = acc_global && (acc_field == REG_MALFORMED_COUNT[FIELD_W-1:0]);

  // commit
  wire commit_gate_en;
  wire commit_en;

  assign commit_gate_en = wr_gate_en && sel_commit && acc_wdata[COMMIT_BIT] && wr_mask[COMMIT_BIT];
  assign commit_en = wr_done && sel_commit && acc_wdata[COMMIT_BIT] && wr_mask[COMMIT_BIT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_commit <= 1'b0;
    end else begin
      csr_commit <= commit_en;
    end
  end

  // control and interrupt enables
  bv_csr_reg #(
      .WIDTH(1)
  ) u_ctrl (
      .clk    (clk),
      .rst_n  (rst_n),
      .gate_en(force_on || (wr_gate_en && sel_ctrl)),
      .load   (wr_done && sel_ctrl && wr_mask[CTRL_CG_FORCE_BIT]),
      .d      (acc_wdata[CTRL_CG_FORCE_BIT]),
      .q      (cfg_cg_force)
  );

  wire [IRQ_W-1:0] irq_enable;
  wire [IRQ_W-1:0] irq_status;

  bv_csr_reg #(
      .WIDTH(IRQ_W)
  ) u_irq_enable (
      .clk    (clk),
      .rst_n  (rst_n),
      .gate_en(force_on || (wr_gate_en && sel_irq_enable)),
      .load   (wr_done && sel_irq_enable),
      .d      ((irq_enable & ~wr_mask[IRQ_W-1:0]) | (acc_wdata[IRQ_W-1:0] & wr_mask[IRQ_W-1:0])),
      .q      (irq_enable)
  );

  // interrupt status, an event in the cycle of a clear keeps its bit
  wire [IRQ_W-1:0] irq_event;
  wire [IRQ_W-1:0] irq_clear;

  assign irq_event[IRQ_HDRM_OVF_BIT] = |adm_hovf_valid_s3;
  assign irq_event[IRQ_REL_ERR_BIT] = |adm_relerr_valid_s3;
  assign irq_event[IRQ_MALFORMED_BIT] = |adm_malformed_s3;
  assign irq_clear = (wr_done && sel_irq_status) ? acc_wdata[IRQ_W-1:0] & wr_mask[IRQ_W-1:0]
      : {IRQ_W{1'b0}};

  bv_csr_reg #(
      .WIDTH(IRQ_W)
  ) u_irq_status (
      .clk    (clk),
      .rst_n  (rst_n),
      .gate_en(force_on || (|irq_event) || (wr_gate_en && sel_irq_status)),
      .load   ((|irq_event) || (|irq_clear)),
      .d      ((irq_status & ~irq_clear) | irq_event),
      .q      (irq_status)
  );

  assign irq = |(irq_status & irq_enable);

  // error events, registered once more for the counters
  wire [EVENT_W-1:0] event_in;
  wire [EVENT_W-1:0] event_q;
  wire event_load;
  wire [1:0] hovf_event;
  wire [1:0] relerr_event;
  wire [3:0] malformed_event;

  assign event_in = {adm_malformed_s3, adm_relerr_valid_s3, adm_hovf_valid_s3};
  assign event_load = (|event_in) || (|event_q);
  assign {malformed_event, relerr_event, hovf_event} = event_q;

  bv_csr_reg #(
      .WIDTH(EVENT_W)
  ) u_event (
      .clk    (clk),
      .rst_n  (rst_n),
      .gate_en(force_on || event_load),
      .load   (event_load),
      .d      (event_in),
      .q      (event_q)
  );

  // global error counters
  wire [2:0] hovf_add;
  wire [2:0] relerr_add;
  wire [2:0] malformed_add;
  wire [STAT_W-1:0] hovf_count;
  wire [STAT_W-1:0] relerr_count;
  wire [STAT_W-1:0] malformed_count;

  assign hovf_add = {2'b00, hovf_event[0]} + {2'b00, hovf_event[1]};
  assign relerr_add = {2'b00, relerr_event[0]} + {2'b00, relerr_event[1]};
  assign malformed_add = {2'b00, malformed_event[0]} + {2'b00, malformed_event[1]}
      + {2'b00, malformed_event[2]} + {2'b00, malformed_event[3]};

  // saturating sums
  wire [  STAT_W:0] hovf_sum;
  wire [  STAT_W:0] relerr_sum;
  wire [  STAT_W:0] malformed_sum;
  wire [STAT_W-1:0] hovf_next;
  wire [STAT_W-1:0] relerr_next;
  wire [STAT_W-1:0] malformed_next;

  assign hovf_sum = {1'b0, hovf_count} + {{(STAT_W - 2) {1'b0}}, hovf_add};
  assign relerr_sum = {1'b0, relerr_count} + {{(STAT_W - 2) {1'b0}}, relerr_add};
  assign malformed_sum = {1'b0, malformed_count} + {{(STAT_W - 2) {1'b0}}, malformed_add};
  assign hovf_next = hovf_sum[STAT_W] ? {STAT_W{1'b1}} : hovf_sum[STAT_W-1:0];
  assign relerr_next = relerr_sum[STAT_W] ? {STAT_W{1'b1}} : relerr_sum[STAT_W-1:0];
  assign malformed_next = malformed_sum[STAT_W] ? {STAT_W{1'b1}} : malformed_sum[STAT_W-1:0];

  // a read reloads the counter with the events of its own cycle
  wire hovf_clear;
  wire relerr_clear;
  wire malformed_clear;

  assign hovf_clear = rd_done && sel_hovf_count;
  assign relerr_clear = rd_done && sel_relerr_count;
  assign malformed_clear = rd_done && sel_malformed_count;

  bv_csr_reg #(
      .WIDTH(STAT_W)
  ) u_hovf_count (
      .clk    (clk),
      .rst_n  (rst_n),
      .gate_en(force_on || (|hovf_event) || (rd_gate_en && sel_hovf_count)),
      .load   (hovf_clear || (|hovf_event)),
      .d      (hovf_clear ? {{(STAT_W - 3) {1'b0}}, hovf_add} : hovf_next),
      .q      (hovf_count)
  );

  bv_csr_reg #(
      .WIDTH(STAT_W)
  ) u_relerr_count (
      .clk    (clk),
      .rst_n  (rst_n),
      .gate_en(force_on || (|relerr_event) || (rd_gate_en && sel_relerr_count)),
      .load   (relerr_clear || (|relerr_event)),
      .d      (relerr_clear ? {{(STAT_W - 3) {1'b0}}, relerr_add} : relerr_next),
      .q      (relerr_count)
  );

  bv_csr_reg #(
      .WIDTH(STAT_W)
  ) u_malformed_count (
      .clk    (clk),
      .rst_n  (rst_n),
      .gate_en(force_on || (|malformed_event) || (rd_gate_en && sel_malformed_count)),
      .load   (malformed_clear || (|malformed_event)),
      .d      (malformed_clear ? {{(STAT_W - 3) {1'b0}}, malformed_add} : malformed_next),
      .q      (malformed_count)
  );

  // configuration sets
  wire [APB_DATA_W-1:0] cfg_rdata;

  bv_csr_cfg #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PRIOS(NUM_PRIOS),
      .NUM_CELLS(NUM_CELLS),
      .ENTRY_W  (ENTRY_W),
      .FIELD_W  (FIELD_W)
  ) u_cfg (
      .clk                 (clk),
      .rst_n               (rst_n),
      .force_on            (force_on),
      .wr_gate_en          (wr_gate_en),
      .wr_en               (wr_done),
      .commit_gate_en      (commit_gate_en),
      .commit_en           (commit_en),
      .sel_global          (acc_global),
      .sel_gprof           (acc_gprof),
      .sel_qprof           (acc_qprof),
      .sel_curve           (acc_curve),
      .sel_gsel            (acc_gsel),
      .sel_qsel            (acc_qsel),
      .sel_pfc             (acc_pfc),
      .entry               (acc_entry),
      .field               (acc_field),
      .wr_data             (acc_wdata),
      .wr_mask             (wr_mask),
      .rd_data             (cfg_rdata),
      .cfg_shared_size     (cfg_shared_size),
      .cfg_hdrm_size       (cfg_hdrm_size),
      .cfg_ewma_weight     (cfg_ewma_weight),
      .cfg_gprof_reserve   (cfg_gprof_reserve),
      .cfg_gprof_hdrm_limit(cfg_gprof_hdrm_limit),
      .cfg_gprof_xon_offset(cfg_gprof_xon_offset),
      .cfg_gprof_alpha     (cfg_gprof_alpha),
      .cfg_gprof_lossless  (cfg_gprof_lossless),
      .cfg_qprof_reserve   (cfg_qprof_reserve),
      .cfg_qprof_alpha     (cfg_qprof_alpha),
      .cfg_qprof_ecn_en    (cfg_qprof_ecn_en),
      .cfg_qprof_ewma_en   (cfg_qprof_ewma_en),
      .cfg_qprof_curve     (cfg_qprof_curve),
      .cfg_gsel            (cfg_gsel),
      .cfg_qsel            (cfg_qsel),
      .cfg_curve_k         (cfg_curve_k),
      .cfg_curve_p         (cfg_curve_p),
      .cfg_curve_slope     (cfg_curve_slope),
      .cfg_pfc_en          (cfg_pfc_en),
      .cfg_pfc_quanta      (cfg_pfc_quanta),
      .cfg_pfc_refresh     (cfg_pfc_refresh)
  );

  // live counters
  wire [APB_DATA_W-1:0] live_rdata;

  bv_csr_live #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PRIOS(NUM_PRIOS),
      .NUM_CELLS(NUM_CELLS),
      .ENTRY_W  (ENTRY_W),
      .FIELD_W  (FIELD_W),
      .INDEX_W  (INDEX_W)
  ) u_live (
      .sel_gcnt       (acc_gcnt),
      .sel_qcnt       (acc_qcnt),
      .sel_total      (acc_total),
      .sel_pool_use   (acc_pool_use),
      .entry          (acc_entry),
      .field          (acc_field),
      .index          (acc_index),
      .acct_g_res_use (acct_g_res_use),
      .acct_g_sh_use  (acct_g_sh_use),
      .acct_g_hr_use  (acct_g_hr_use),
      .acct_q_res_use (acct_q_res_use),
      .acct_q_sh_use  (acct_q_sh_use),
      .acct_in_total  (acct_in_total),
      .acct_out_total (acct_out_total),
      .acct_in_sh_use (acct_in_sh_use),
      .acct_out_sh_use(acct_out_sh_use),
      .acct_hr_use    (acct_hr_use),
      .ecn_q_ewma     (ecn_q_ewma),
      .pfc_xoff       (pfc_xoff),
      .rd_data        (live_rdata)
  );

  // read data
  reg [APB_DATA_W-1:0] global_rdata;

  always @(*) begin
    global_rdata = {APB_DATA_W{1'b0}};
    if (acc_global) begin
      case (acc_field)
        REG_ID[FIELD_W-1:0]: global_rdata = ID_VALUE;
        REG_BUILD[FIELD_W-1:0]: begin
          global_rdata[BUILD_PORTS_LSB+:4]  = BUILD_PORTS;
          global_rdata[BUILD_PRIOS_LSB+:4]  = BUILD_PRIOS;
          global_rdata[BUILD_CNT_W_LSB+:5]  = BUILD_CNT_W;
          global_rdata[BUILD_CELLS_LSB+:16] = BUILD_CELLS;
        end
        REG_CTRL[FIELD_W-1:0]: global_rdata[CTRL_CG_FORCE_BIT] = cfg_cg_force;
        REG_IRQ_STATUS[FIELD_W-1:0]: global_rdata[IRQ_W-1:0] = irq_status;
        REG_IRQ_ENABLE[FIELD_W-1:0]: global_rdata[IRQ_W-1:0] = irq_enable;
        REG_HDRM_OVF_COUNT[FIELD_W-1:0]: global_rdata = hovf_count;
        REG_REL_ERR_COUNT[FIELD_W-1:0]: global_rdata = relerr_count;
        REG_MALFORMED_COUNT[FIELD_W-1:0]: global_rdata = malformed_count;
        default: global_rdata = {APB_DATA_W{1'b0}};
      endcase
    end
  end

  assign prdata = !rd_done ? {APB_DATA_W{1'b0}}
      : (apb_state == APB_STAT) ? stat_csr_data : (global_rdata | cfg_rdata | live_rdata);
  assign pslverr = pready && acc_err;

endmodule
