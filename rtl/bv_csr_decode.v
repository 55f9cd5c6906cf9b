module bv_csr_decode (
    paddr,
    pwrite,
    dec_err,
    dec_global,
    dec_gprof,
    dec_qprof,
    dec_curve,
    dec_gsel,
    dec_qsel,
    dec_pfc,
    dec_gcnt,
    dec_qcnt,
    dec_total,
    dec_pool_use,
    dec_stat,
    dec_entry,
    dec_field,
    dec_index,
    dec_stat_index
);

  parameter NUM_PORTS = 4;
  parameter NUM_PRIOS = 8;
  parameter NUM_CELLS = 16384;
  parameter ENTRY_W = 3;
  parameter FIELD_W = 8;
  parameter INDEX_W = 6;

  `include "bv_defs.vh"
  `include "bv_widths.vh"

  // the address map has room for 8 ports of 8 priorities in every build
  localparam MAP_PORTS = 8;
  localparam MAP_PRIOS = 8;

  // window sizes and entry shifts
  localparam PROF_SHIFT = $clog2(PROF_STRIDE);
  localparam CURVE_SHIFT = $clog2(CURVE_STRIDE);
  localparam SEL_SHIFT = $clog2(SEL_STRIDE);
  localparam PFC_SHIFT = $clog2(PFC_STRIDE);
  localparam CNT_SHIFT = $clog2(CNT_STRIDE);
  localparam TOTAL_SHIFT = $clog2(PORT_TOTAL_STRIDE);
  localparam STAT_SHIFT = $clog2(STAT_STRIDE);
  localparam [APB_ADDR_W-1:0] GPROF_MASK = NUM_GPROF * PROF_STRIDE - 1;
  localparam [APB_ADDR_W-1:0] QPROF_MASK = NUM_QPROF * PROF_STRIDE - 1;
  localparam [APB_ADDR_W-1:0] CURVE_MASK = NUM_CURVES * CURVE_STRIDE - 1;
  localparam [APB_ADDR_W-1:0] SEL_MASK = MAP_PORTS * SEL_STRIDE - 1;
  localparam [APB_ADDR_W-1:0] PFC_MASK = MAP_PORTS * PFC_STRIDE - 1;
  localparam [APB_ADDR_W-1:0] CNT_MASK = MAP_PORTS * MAP_PRIOS * CNT_STRIDE - 1;
  localparam [APB_ADDR_W-1:0] TOTAL_MASK = MAP_PORTS * PORT_TOTAL_STRIDE - 1;
  localparam [APB_ADDR_W-1:0] STAT_MASK = MAP_PORTS * MAP_PRIOS * STAT_STRIDE - 1;
  localparam [APB_ADDR_W-1:0] CURVE_END = CURVE_SLOPE0 + NUM_SEGS * 4;

  // statistics entry bases
  localparam [31:0] Q_MARKS_VALUE = NUM_QUEUES;
  localparam [31:0] G_XOFF_VALUE = 2 * NUM_QUEUES;
  localparam [31:0] G_HOVF_VALUE = 2 * NUM_QUEUES + NUM_GROUPS;
  localparam [STAT_IDX_W-1:0] STAT_Q_DROPS = {STAT_IDX_W{1'b0}};
  localparam [STAT_IDX_W-1:0] STAT_Q_MARKS = Q_MARKS_VALUE[STAT_IDX_W-1:0];
  localparam [STAT_IDX_W-1:0] STAT_G_XOFF = G_XOFF_VALUE[STAT_IDX_W-1:0];
  localparam [STAT_IDX_W-1:0] STAT_G_HOVF = G_HOVF_VALUE[STAT_IDX_W-1:0];

  // build limits
  localparam [31:0] PRIOS_VALUE = NUM_PRIOS;
  localparam [31:0] PORT_PRESENT_VALUE = (1 << NUM_PORTS) - 1;
  localparam [31:0] PRIO_PRESENT_VALUE = (1 << NUM_PRIOS) - 1;
  localparam [MAP_PORTS-1:0] PORT_PRESENT = PORT_PRESENT_VALUE[MAP_PORTS-1:0];
  localparam [MAP_PRIOS-1:0] PRIO_PRESENT = PRIO_PRESENT_VALUE[MAP_PRIOS-1:0];
  localparam [INDEX_W-1:0] INDEX_PRIOS = PRIOS_VALUE[INDEX_W-1:0];
  localparam [STAT_IDX_W-1:0] STAT_PRIOS = PRIOS_VALUE[STAT_IDX_W-1:0];

  input [APB_ADDR_W-1:0] paddr;
  input pwrite;
  output dec_err;
  output dec_global;
  output dec_gprof;
  output dec_qprof;
  output dec_curve;
  output dec_gsel;
  output dec_qsel;
  output dec_pfc;
  output dec_gcnt;
  output dec_qcnt;
  output dec_total;
  output dec_pool_use;
  output dec_stat;
  output reg [ENTRY_W-1:0] dec_entry;
  output reg [FIELD_W-1:0] dec_field;
  output [INDEX_W-1:0] dec_index;
  output [STAT_IDX_W-1:0] dec_stat_index;

  // address windows
  wire misaligned;
  wire in_gprof;
  wire in_qprof;
  wire in_curve;
  wire in_gsel;
  wire in_qsel;
  wire in_pfc;
  wire in_gcnt;
  wire in_qcnt;
  wire in_total;
  wire in_qstat;
  wire in_gstat;

  assign misaligned = |paddr[1:0];
  assign in_gprof = (paddr & ~GPROF_MASK) == REG_GPROF_BASE;
  assign in_qprof = (paddr & ~QPROF_MASK) == REG_QPROF_BASE;
  assign in_curve = (paddr & ~CURVE_MASK) == REG_CURVE_BASE;
  assign in_gsel = (paddr & ~SEL_MASK) == REG_GSEL_BASE;
  assign in_qsel = (paddr & ~SEL_MASK) == REG_QSEL_BASE;
  assign in_pfc = (paddr & ~PFC_MASK) == REG_PFC_BASE;
  assign in_gcnt = (paddr & ~CNT_MASK) == REG_GCNT_BASE;
  assign in_qcnt = (paddr & ~CNT_MASK) == REG_QCNT_BASE;
  assign in_total = (paddr & ~TOTAL_MASK) == REG_PORT_TOTAL_BASE;
  assign in_qstat = (paddr & ~STAT_MASK) == REG_QSTAT_BASE;
  assign in_gstat = (paddr & ~STAT_MASK) == REG_GSTAT_BASE;

  // global registers
  reg global_hit;
  reg global_read_only;

  always @(*) begin
    global_hit = 1'b1;
    global_read_only = 1'b0;
    case (paddr)
      REG_ID, REG_BUILD, REG_HDRM_OVF_COUNT, REG_REL_ERR_COUNT, REG_MALFORMED_COUNT: begin
        global_read_only = 1'b1;
      end
      REG_COMMIT, REG_CTRL, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_SHARED_POOL_SIZE,
          REG_HDRM_POOL_SIZE, REG_EWMA_WEIGHT: begin
        global_read_only = 1'b0;
      end
      default: begin
        global_hit = 1'b0;
      end
    endcase
  end

  // fields inside each window
  wire [FIELD_W-1:0] prof_field;
  wire [FIELD_W-1:0] curve_field;
  wire [FIELD_W-1:0] pfc_field;
  wire [FIELD_W-1:0] cnt_field;
  wire [FIELD_W-1:0] total_field;
  wire [FIELD_W-1:0] stat_field;
  wire [FIELD_W-1:0] window_field;
  wire pool_use_hit;

  assign prof_field = {{(FIELD_W - PROF_SHIFT) {1'b0}}, paddr[PROF_SHIFT-1:0]};
  assign curve_field = {{(FIELD_W - CURVE_SHIFT) {1'b0}}, paddr[CURVE_SHIFT-1:0]};
  assign pfc_field = {{(FIELD_W - PFC_SHIFT) {1'b0}}, paddr[PFC_SHIFT-1:0]};
  assign cnt_field = {{(FIELD_W - CNT_SHIFT) {1'b0}}, paddr[CNT_SHIFT-1:0]};
  assign total_field = {{(FIELD_W - TOTAL_SHIFT) {1'b0}}, paddr[TOTAL_SHIFT-1:0]};
  assign stat_field = {{(FIELD_W - STAT_SHIFT) {1'b0}}, paddr[STAT_SHIFT-1:0]};
  assign window_field = paddr[FIELD_W-1:0];
  assign pool_use_hit = (paddr == REG_SHARED_USE_IN) || (paddr == REG_SHARED_USE_OUT)
      || (paddr == REG_HDRM_POOL_USE);

  // entries, ports and priorities
  wire [ENTRY_W-1:0] prof_entry;
  wire [ENTRY_W-1:0] curve_entry;
  wire [ENTRY_W-1:0] sel_entry;
  wire [ENTRY_W-1:0] pfc_entry;
  wire [ENTRY_W-1:0] total_entry;
  wire [PORT_W-1:0] cnt_port;
  wire [PRIO_W-1:0] cnt_prio;
  wire [PORT_W-1:0] stat_port;
  wire [PRIO_W-1:0] stat_prio;
  wire cnt_in_build;
  wire stat_in_build;

  assign prof_entry = paddr[PROF_SHIFT+:ENTRY_W];
  assign curve_entry = {{(ENTRY_W - CURVE_SEL_W) {1'b0}}, paddr[CURVE_SHIFT+:CURVE_SEL_W]};
  assign sel_entry = paddr[SEL_SHIFT+:ENTRY_W];
  assign pfc_entry = paddr[PFC_SHIFT+:ENTRY_W];
  assign total_entry = paddr[TOTAL_SHIFT+:ENTRY_W];
  assign cnt_port = paddr[CNT_SHIFT+PRIO_W+:PORT_W];
  assign cnt_prio = paddr[CNT_SHIFT+:PRIO_W];
  assign stat_port = paddr[STAT_SHIFT+PRIO_W+:PORT_W];
  assign stat_prio = paddr[STAT_SHIFT+:PRIO_W];
  assign cnt_in_build = PORT_PRESENT[cnt_port] && PRIO_PRESENT[cnt_prio];
  assign stat_in_build = PORT_PRESENT[stat_port] && PRIO_PRESENT[stat_prio];

  // dense group and queue index, port * NUM_PRIOS + priority
  reg [STAT_IDX_W-1:0] stat_base;

  assign dec_index = {{PRIO_W{1'b0}}, cnt_port} * INDEX_PRIOS + {{PORT_W{1'b0}}, cnt_prio};

  always @(*) begin
    case ({
      in_gstat, stat_field == QSTAT_MARKS[FIELD_W-1:0]
    })
      2'b01:   stat_base = STAT_Q_MARKS;
      2'b10:   stat_base = STAT_G_XOFF;
      2'b11:   stat_base = STAT_G_HOVF;
      default: stat_base = STAT_Q_DROPS;
    endcase
  end

  assign dec_stat_index = stat_base + {{(STAT_IDX_W - PORT_W) {1'b0}}, stat_port} * STAT_PRIOS
      + {{(STAT_IDX_W - PRIO_W) {1'b0}}, stat_prio};

  // register selects
  wire dec_read_only;
  wire dec_in_build;

  assign dec_global = global_hit;
  assign dec_gprof = in_gprof;
  assign dec_qprof = in_qprof
      && ((prof_field == QPROF_RESERVE[FIELD_W-1:0]) || (prof_field == QPROF_CTRL[FIELD_W-1:0]));
  assign dec_curve = in_curve && (curve_field < CURVE_END[FIELD_W-1:0]);
  assign dec_gsel = in_gsel;
  assign dec_qsel = in_qsel;
  assign dec_pfc = in_pfc && (pfc_field <= PFC_REFRESH[FIELD_W-1:0]);
  assign dec_gcnt = in_gcnt;
  assign dec_qcnt = in_qcnt && (cnt_field <= QCNT_EWMA[FIELD_W-1:0]);
  assign dec_total = in_total;
  assign dec_pool_use = pool_use_hit;
  assign dec_stat = in_qstat || in_gstat;

  assign dec_read_only = (dec_global && global_read_only) || dec_gcnt || dec_qcnt || dec_total
      || dec_pool_use || dec_stat;
  assign dec_in_build = !((dec_gsel && !PORT_PRESENT[sel_entry])
      || (dec_qsel && !PORT_PRESENT[sel_entry])
      || (dec_pfc && !PORT_PRESENT[pfc_entry])
      || (dec_total && !PORT_PRESENT[total_entry])
      || ((dec_gcnt || dec_qcnt) && !cnt_in_build)
      || (dec_stat && !stat_in_build));
  assign dec_err = misaligned || (pwrite && dec_read_only) || !dec_in_build
      || !(dec_global || dec_gprof || dec_qprof || dec_curve || dec_gsel || dec_qsel || dec_pfc
      || dec_gcnt || dec_qcnt || dec_total || dec_pool_use || dec_stat);

  always @(*) begin
    dec_entry = {ENTRY_W{1'b0}};
    dec_field = window_field;
    if (in_gprof || in_qprof) begin
      dec_entry = prof_entry;
      dec_field = prof_field;
    end else if (in_curve) begin
      dec_entry = curve_entry;
      dec_field = curve_field;
    end else if (in_gsel || in_qsel) begin
      dec_entry = sel_entry;
      dec_field = {FIELD_W{1'b0}};
    end else if (in_pfc) begin
      dec_entry = pfc_entry;
      dec_field = pfc_field;
    end else if (in_gcnt || in_qcnt) begin
      dec_field = cnt_field;
    end else if (in_total) begin
      dec_entry = total_entry;
      dec_field = total_field;
    end
  end

endmodule
