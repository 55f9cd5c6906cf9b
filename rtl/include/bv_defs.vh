// fixed field widths
localparam PORT_W = 3;
localparam PRIO_W = 3;
localparam LEN_W = 6;
localparam TAG_W = 16;
localparam ALPHA_W = 3;
localparam CURVE_SEL_W = 2;
localparam PROF_SEL_W = 3;
localparam NUM_GPROF = 8;
localparam NUM_QPROF = 8;
localparam NUM_CURVES = 4;
localparam NUM_SEGS = 4;
localparam PROB_W = 16;
localparam SLOPE_TERM_W = 6;
localparam SLOPE_W = 2 * SLOPE_TERM_W;
localparam EWMA_FRAC = 10;
localparam EWMA_WEIGHT_W = 4;
localparam QUANTA_W = 16;
localparam REFRESH_W = 16;
localparam PFC_CLASSES = 8;
localparam STAT_W = 32;

// apb
localparam APB_ADDR_W = 16;
localparam APB_DATA_W = 32;

// verdict reason codes
localparam REASON_W = 3;
localparam [REASON_W-1:0] RSN_ADMIT = 3'd0;
localparam [REASON_W-1:0] RSN_DROP_THRESH = 3'd1;
localparam [REASON_W-1:0] RSN_DROP_POOL = 3'd2;
localparam [REASON_W-1:0] RSN_DROP_HDRM = 3'd3;
localparam [REASON_W-1:0] RSN_MALFORMED = 3'd4;

// release response error codes
localparam RERR_W = 2;
localparam [RERR_W-1:0] RERR_NONE = 2'd0;
localparam [RERR_W-1:0] RERR_MALFORMED = 2'd1;
localparam [RERR_W-1:0] RERR_COUNT = 2'd2;

// slope term fields
localparam SLOPE_EN_BIT = 5;
localparam SLOPE_RIGHT_BIT = 4;
localparam SLOPE_SHIFT_W = 4;

// lfsr
localparam [PROB_W-1:0] LFSR_POLY = 16'hB400;
localparam [PROB_W-1:0] LFSR_SEED_0 = 16'hACE1;
localparam [PROB_W-1:0] LFSR_SEED_1 = 16'h5EED;
localparam LFSR_LEAP = 16;

// alpha code of one
localparam [ALPHA_W-1:0] ALPHA_ONE = 3'd4;

// register offsets, global
localparam [APB_ADDR_W-1:0] REG_ID = 16'h0000;
localparam [APB_ADDR_W-1:0] REG_BUILD = 16'h0004;
localparam [APB_ADDR_W-1:0] REG_COMMIT = 16'h0008;
localparam [APB_ADDR_W-1:0] REG_CTRL = 16'h000C;
localparam [APB_ADDR_W-1:0] REG_IRQ_STATUS = 16'h0010;
localparam [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 16'h0014;
localparam [APB_ADDR_W-1:0] REG_HDRM_OVF_COUNT = 16'h0018;
localparam [APB_ADDR_W-1:0] REG_REL_ERR_COUNT = 16'h001C;
localparam [APB_ADDR_W-1:0] REG_MALFORMED_COUNT = 16'h0020;
localparam [APB_ADDR_W-1:0] REG_SHARED_POOL_SIZE = 16'h0040;
localparam [APB_ADDR_W-1:0] REG_HDRM_POOL_SIZE = 16'h0044;
localparam [APB_ADDR_W-1:0] REG_EWMA_WEIGHT = 16'h0048;

// register blocks and strides
localparam [APB_ADDR_W-1:0] REG_GPROF_BASE = 16'h0100;
localparam [APB_ADDR_W-1:0] REG_QPROF_BASE = 16'h0200;
localparam PROF_STRIDE = 16;
localparam [APB_ADDR_W-1:0] REG_CURVE_BASE = 16'h0300;
localparam CURVE_STRIDE = 64;
localparam [APB_ADDR_W-1:0] REG_GSEL_BASE = 16'h0400;
localparam [APB_ADDR_W-1:0] REG_QSEL_BASE = 16'h0420;
localparam SEL_STRIDE = 4;
localparam [APB_ADDR_W-1:0] REG_PFC_BASE = 16'h0500;
localparam PFC_STRIDE = 16;
localparam [APB_ADDR_W-1:0] REG_GCNT_BASE = 16'h1000;
localparam [APB_ADDR_W-1:0] REG_QCNT_BASE = 16'h1400;
localparam CNT_STRIDE = 16;
localparam [APB_ADDR_W-1:0] REG_PORT_TOTAL_BASE = 16'h1800;
localparam PORT_TOTAL_STRIDE = 8;
localparam [APB_ADDR_W-1:0] REG_SHARED_USE_IN = 16'h1840;
localparam [APB_ADDR_W-1:0] REG_SHARED_USE_OUT = 16'h1844;
localparam [APB_ADDR_W-1:0] REG_HDRM_POOL_USE = 16'h1848;
localparam [APB_ADDR_W-1:0] REG_QSTAT_BASE = 16'h2000;
localparam [APB_ADDR_W-1:0] REG_GSTAT_BASE = 16'h2400;
localparam STAT_STRIDE = 8;

// offsets inside a group profile
localparam [APB_ADDR_W-1:0] GPROF_RESERVE = 16'h0;
localparam [APB_ADDR_W-1:0] GPROF_CTRL = 16'h4;
localparam [APB_ADDR_W-1:0] GPROF_HDRM_LIMIT = 16'h8;
localparam [APB_ADDR_W-1:0] GPROF_XON_OFFSET = 16'hC;

// offsets inside a queue profile
localparam [APB_ADDR_W-1:0] QPROF_RESERVE = 16'h0;
localparam [APB_ADDR_W-1:0] QPROF_CTRL = 16'h4;

// offsets inside a curve
localparam [APB_ADDR_W-1:0] CURVE_K0 = 16'h00;
localparam [APB_ADDR_W-1:0] CURVE_P0 = 16'h14;
localparam [APB_ADDR_W-1:0] CURVE_SLOPE0 = 16'h24;

// offsets inside a port's pfc block
localparam [APB_ADDR_W-1:0] PFC_CTRL = 16'h0;
localparam [APB_ADDR_W-1:0] PFC_QUANTA = 16'h4;
localparam [APB_ADDR_W-1:0] PFC_REFRESH = 16'h8;

// offsets inside a group counter block
localparam [APB_ADDR_W-1:0] GCNT_RESERVE_USE = 16'h0;
localparam [APB_ADDR_W-1:0] GCNT_SHARED_USE = 16'h4;
localparam [APB_ADDR_W-1:0] GCNT_HDRM_USE = 16'h8;
localparam [APB_ADDR_W-1:0] GCNT_STATE = 16'hC;

// offsets inside a queue counter block
localparam [APB_ADDR_W-1:0] QCNT_RESERVE_USE = 16'h0;
localparam [APB_ADDR_W-1:0] QCNT_SHARED_USE = 16'h4;
localparam [APB_ADDR_W-1:0] QCNT_EWMA = 16'h8;

// offsets inside a port total pair
localparam [APB_ADDR_W-1:0] PORT_TOTAL_IN = 16'h0;
localparam [APB_ADDR_W-1:0] PORT_TOTAL_OUT = 16'h4;

// offsets inside a statistics pair
localparam [APB_ADDR_W-1:0] QSTAT_DROPS = 16'h0;
localparam [APB_ADDR_W-1:0] QSTAT_MARKS = 16'h4;
localparam [APB_ADDR_W-1:0] GSTAT_XOFF_CYCLES = 16'h0;
localparam [APB_ADDR_W-1:0] GSTAT_HDRM_OVF = 16'h4;

// register fields
localparam [31:0] ID_VALUE = 32'h4256_0100;
localparam CTRL_CG_FORCE_BIT = 0;
localparam COMMIT_BIT = 0;
localparam IRQ_HDRM_OVF_BIT = 0;
localparam IRQ_REL_ERR_BIT = 1;
localparam IRQ_MALFORMED_BIT = 2;
localparam IRQ_W = 3;
localparam PROF_ALPHA_LSB = 0;
localparam GPROF_LOSSLESS_BIT = 8;
localparam QPROF_ECN_EN_BIT = 8;
localparam QPROF_EWMA_EN_BIT = 9;
localparam QPROF_CURVE_LSB = 16;
localparam SEL_FIELD_STRIDE = 4;
localparam PFC_ENABLE_BIT = 0;
localparam GSTATE_XOFF_BIT = 0;
localparam BUILD_PORTS_LSB = 0;
localparam BUILD_PRIOS_LSB = 4;
localparam BUILD_CNT_W_LSB = 8;
localparam BUILD_CELLS_LSB = 16;
localparam SLOPE_TERM1_LSB = 8;
localparam EWMA_WEIGHT_MAX = 10;
