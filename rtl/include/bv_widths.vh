// derived from NUM_PORTS, NUM_PRIOS and NUM_CELLS of the including module
localparam NUM_GROUPS = NUM_PORTS * NUM_PRIOS;
localparam NUM_QUEUES = NUM_PORTS * NUM_PRIOS;
localparam CNT_W = $clog2(NUM_CELLS + 1);
localparam GIDX_W = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1;
localparam QIDX_W = GIDX_W;
localparam PIDX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
localparam EWMA_W = CNT_W + 10;
localparam NUM_STAT = 2 * NUM_QUEUES + 2 * NUM_GROUPS;
localparam STAT_IDX_W = $clog2(NUM_STAT);
