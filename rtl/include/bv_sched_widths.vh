// derived from NUM_PORTS, NUM_PRIOS and NUM_CELLS of the including module
localparam NUM_QUEUES = NUM_PORTS * NUM_PRIOS;
localparam CNT_W = $clog2(NUM_CELLS + 1);
localparam QIDX_W = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1;
localparam PIDX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
