// fixed field widths
localparam PORT_W = 3;
localparam QUEUE_W = 3;
localparam NODE_W = 2;
localparam NUM_NODES = 4;
localparam NUM_LANES = 2;
localparam LEN_W = 14;
localparam QUANTUM_W = 20;
localparam DEFICIT_W = 22;
localparam FRAC_W = 16;
localparam RATE_W = 24;
localparam BURST_W = 20;
localparam TOKEN_W = 38;
localparam OVERHEAD_W = 8;
localparam PAUSE_W = 16;
localparam INCR_W = 16;
localparam PFC_CLASSES = 8;
localparam OUT_DEPTH = 32;
localparam OUT_CNT_W = 6;

// limits and reset values
localparam [QUANTUM_W-1:0] QUANTUM_MIN = 20'd16383;
localparam [QUANTUM_W-1:0] QUANTUM_RESET = 20'd16384;
localparam [INCR_W-1:0] INCR_RESET = 16'd38400;
localparam [OVERHEAD_W-1:0] OVERHEAD_RESET = 8'd20;
localparam [PAUSE_W-1:0] PAUSE_MAX = 16'hFFFF;

// apb
localparam APB_ADDR_W = 16;
localparam APB_DATA_W = 32;

// error status bits
localparam ERR_ENQ_RANGE_BIT = 0;
localparam ERR_ENQ_OVERFLOW_BIT = 1;
localparam ERR_RPT_EMPTY_BIT = 2;
localparam ERR_RPT_ZERO_BIT = 3;
localparam ERR_W = 4;

// register offsets, global
localparam [APB_ADDR_W-1:0] REG_ID = 16'h0000;
localparam [APB_ADDR_W-1:0] REG_BUILD = 16'h0004;
localparam [APB_ADDR_W-1:0] REG_ERR_STATUS = 16'h0010;
localparam [APB_ADDR_W-1:0] REG_ERR_ENABLE = 16'h0014;

// register blocks and strides
localparam [APB_ADDR_W-1:0] REG_PORT_BASE = 16'h0100;
localparam PORT_STRIDE = 32;
localparam [APB_ADDR_W-1:0] REG_NODE_BASE = 16'h0400;
localparam NODE_STRIDE = 16;
localparam [APB_ADDR_W-1:0] REG_QUEUE_BASE = 16'h1000;
localparam QUEUE_STRIDE = 64;

// offsets inside a port block
localparam [APB_ADDR_W-1:0] PORT_CTRL = 16'h00;
localparam [APB_ADDR_W-1:0] PORT_PAUSE_INCR = 16'h04;
localparam [APB_ADDR_W-1:0] PORT_OVERHEAD = 16'h08;
localparam [APB_ADDR_W-1:0] PORT_PAUSE_CLEAR = 16'h0C;
localparam [APB_ADDR_W-1:0] PORT_OUTSTANDING = 16'h10;

// offsets inside a node block
localparam [APB_ADDR_W-1:0] NODE_CFG = 16'h0;
localparam [APB_ADDR_W-1:0] NODE_QUANTUM = 16'h4;
localparam [APB_ADDR_W-1:0] NODE_DEFICIT = 16'h8;

// offsets inside a queue block
localparam [APB_ADDR_W-1:0] QUEUE_CFG = 16'h00;
localparam [APB_ADDR_W-1:0] QUEUE_QUANTUM = 16'h04;
localparam [APB_ADDR_W-1:0] QUEUE_SHAPE = 16'h08;
localparam [APB_ADDR_W-1:0] QUEUE_RATE = 16'h0C;
localparam [APB_ADDR_W-1:0] QUEUE_BURST = 16'h10;
localparam [APB_ADDR_W-1:0] QUEUE_COUNT = 16'h14;
localparam [APB_ADDR_W-1:0] QUEUE_DEFICIT = 16'h18;
localparam [APB_ADDR_W-1:0] QUEUE_TOKENS = 16'h1C;
localparam [APB_ADDR_W-1:0] QUEUE_TOKENS_FRAC = 16'h20;
localparam [APB_ADDR_W-1:0] QUEUE_PAUSE = 16'h24;

// register fields
localparam [31:0] ID_VALUE = 32'h4253_0100;
localparam PORT_CTRL_ENABLE_BIT = 0;
localparam NODE_CFG_STRICT_BIT = 0;
localparam QUEUE_CFG_STRICT_BIT = 0;
localparam QUEUE_CFG_NODE_LSB = 4;
localparam QUEUE_SHAPE_ENABLE_BIT = 0;
localparam BUILD_PORTS_LSB = 0;
localparam BUILD_PRIOS_LSB = 4;
localparam BUILD_CNT_W_LSB = 8;
localparam BUILD_CELLS_LSB = 16;
