module bv_sched_cover (
    clk,
    rst_core_n,
    rst_n,
    enq0_valid,
    enq0_ready,
    enq0_port,
    enq0_queue,
    enq1_valid,
    enq1_ready,
    enq1_port,
    enq1_queue,
    grant_valid,
    grant_ready,
    rxpfc_valid,
    rxpfc_ready,
    rxpfc_class_en,
    rxpfc_time,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pready,
    pslverr,
    arb_pick_valid,
    arb_pick_queue,
    backlog_count,
    cfg_port_enable,
    cfg_node_quantum,
    cfg_queue_quantum,
    cfg_shape_en,
    cfg_burst,
    shaper_tokens,
    pause_timer,
    csr_pause_clear
);

  parameter NUM_PORTS = 4;
  parameter NUM_PRIOS = 8;
  parameter NUM_CELLS = 16384;

  // shared include, most of its constants belong to other units
  /* verilator lint_off UNUSEDPARAM */
  `include "bv_sched_defs.vh"
  `include "bv_sched_widths.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam STRB_W = APB_DATA_W / 8;
  localparam [APB_DATA_W-1:0] QUANTUM_TOP = (1 << QUANTUM_W) - 1;

  input clk;
  input rst_core_n;
  input rst_n;
  input enq0_valid;
  input enq0_ready;
  input [PORT_W-1:0] enq0_port;
  input [QUEUE_W-1:0] enq0_queue;
  input enq1_valid;
  input enq1_ready;
  input [PORT_W-1:0] enq1_port;
  input [QUEUE_W-1:0] enq1_queue;
  input [NUM_PORTS-1:0] grant_valid;
  input [NUM_PORTS-1:0] grant_ready;
  input [NUM_PORTS-1:0] rxpfc_valid;
  input [NUM_PORTS-1:0] rxpfc_ready;
  input [NUM_PORTS*PFC_CLASSES-1:0] rxpfc_class_en;
  input [NUM_PORTS*PFC_CLASSES*PAUSE_W-1:0] rxpfc_time;
  input psel;
  input penable;
  input pwrite;
  input [APB_ADDR_W-1:0] paddr;
  input [APB_DATA_W-1:0] pwdata;
  input [STRB_W-1:0] pstrb;
  input pready;
  input pslverr;
  input [NUM_PORTS-1:0] arb_pick_valid;
  input [NUM_PORTS*QUEUE_W-1:0] arb_pick_queue;
  input [NUM_QUEUES*CNT_W-1:0] backlog_count;
  input [NUM_PORTS-1:0] cfg_port_enable;
  input [NUM_PORTS*NUM_NODES*QUANTUM_W-1:0] cfg_node_quantum;
  input [NUM_QUEUES*QUANTUM_W-1:0] cfg_queue_quantum;
  input [NUM_QUEUES-1:0] cfg_shape_en;
  input [NUM_QUEUES*BURST_W-1:0] cfg_burst;
  input [NUM_QUEUES*TOKEN_W-1:0] shaper_tokens;
  input [NUM_QUEUES*PAUSE_W-1:0] pause_timer;
  input [NUM_QUEUES-1:0] csr_pause_clear;

  // notices
  logic enq0_take;
  logic enq1_take;
  logic both_lanes_meet_pick;
  logic refused_at_full;

  always_comb begin
    integer port0;
    integer queue0;
    integer port1;
    integer queue1;
    logic at_full;
    port0 = integer'(enq0_port);
    queue0 = integer'(enq0_queue);
    port1 = integer'(enq1_port);
    queue1 = integer'(enq1_queue);
    enq0_take = enq0_valid && enq0_ready && (port0 < NUM_PORTS) && (queue0 < NUM_PRIOS);
    enq1_take = enq1_valid && enq1_ready && (port1 < NUM_PORTS) && (queue1 < NUM_PRIOS);
    both_lanes_meet_pick = 1'b0;
    refused_at_full = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int q = 0; q < NUM_PRIOS; q++) begin
        at_full = integer'(backlog_count[(p*NUM_PRIOS+q)*CNT_W+:CNT_W]) == NUM_CELLS;
        if (enq0_take && p == port0 && q == queue0 && at_full) refused_at_full = 1'b1;
        if (enq1_take && p == port1 && q == queue1 && at_full) refused_at_full = 1'b1;
        if (enq0_take && enq1_take && p == port0 && q == queue0 && p == port1 && q == queue1 &&
            arb_pick_valid[p] && integer'(arb_pick_queue[p*QUEUE_W+:QUEUE_W]) == q)
          both_lanes_meet_pick = 1'b1;
      end
    end
  end

  // token buckets of shaped queues
  logic bucket_at_burst;
  logic bucket_below_zero;

  always_comb begin
    logic [TOKEN_W-1:0] tokens;
    logic [BURST_W-1:0] burst;
    bucket_at_burst   = 1'b0;
    bucket_below_zero = 1'b0;
    for (int i = 0; i < NUM_QUEUES; i++) begin
      tokens = shaper_tokens[i*TOKEN_W+:TOKEN_W];
      burst  = cfg_burst[i*BURST_W+:BURST_W];
      if (cfg_shape_en[i] && burst != '0 && tokens == {{(TOKEN_W - BURST_W - FRAC_W) {1'b0}}, burst, {FRAC_W{1'b0}}})
        bucket_at_burst = 1'b1;
      if (cfg_shape_en[i] && tokens[TOKEN_W-1]) bucket_below_zero = 1'b1;
    end
  end

  // pfc frames, per priority of the build
  logic [NUM_QUEUES-1:0] frame_load;
  logic [NUM_QUEUES-1:0] frame_zero;
  logic pfc_on_stalled_grant;

  always_comb begin
    integer class_index;
    pfc_on_stalled_grant = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int q = 0; q < NUM_PRIOS; q++) begin
        class_index = p * PFC_CLASSES + q;
        frame_load[p*NUM_PRIOS+q] = rxpfc_valid[p] && rxpfc_ready[p] && rxpfc_class_en[class_index];
        frame_zero[p*NUM_PRIOS+q] = rxpfc_time[class_index*PAUSE_W+:PAUSE_W] == '0;
      end
      if (rxpfc_valid[p] && rxpfc_ready[p] && grant_valid[p] && !grant_ready[p] &&
          (|frame_load[p*NUM_PRIOS+:NUM_PRIOS]))
        pfc_on_stalled_grant = 1'b1;
    end
  end

  // priorities paused by a frame rather than by the reset value
  logic [NUM_QUEUES-1:0] frame_paused;
  logic [NUM_QUEUES-1:0] timer_running;

  initial frame_paused = '0;

  always_comb begin
    for (int i = 0; i < NUM_QUEUES; i++) timer_running[i] = pause_timer[i*PAUSE_W+:PAUSE_W] != '0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      frame_paused <= '0;
    end else begin
      for (int i = 0; i < NUM_QUEUES; i++) begin
        if (frame_load[i]) frame_paused[i] <= !frame_zero[i];
        else if (csr_pause_clear[i] || !timer_running[i]) frame_paused[i] <= 1'b0;
      end
    end
  end

  // apb access by the register map
  logic apb_done;
  logic apb_aligned;
  logic apb_listed;
  logic apb_present;
  logic apb_read_only;
  logic apb_locked;
  logic apb_quantum;
  logic [APB_DATA_W-1:0] apb_quantum_now;
  logic [APB_DATA_W-1:0] apb_quantum_value;
  logic apb_clean_write;

  always_comb begin
    integer address;
    integer port;
    integer node;
    integer queue;
    integer offset;
    logic node_window;
    logic queue_window;
    logic [APB_DATA_W-1:0] lanes;
    address = integer'({paddr[APB_ADDR_W-1:2], 2'b00});
    apb_done = psel && penable && pready;
    apb_aligned = paddr[1:0] == 2'b00;
    apb_listed = 1'b0;
    apb_present = 1'b1;
    apb_read_only = 1'b0;
    apb_quantum = 1'b0;
    node_window = 1'b0;
    queue_window = 1'b0;
    port = 0;
    node = 0;
    queue = 0;
    offset = 0;
    if (address < integer'(REG_PORT_BASE)) begin
      offset = address;
      apb_listed = offset == integer'(REG_ID) || offset == integer'(REG_BUILD) ||
          offset == integer'(REG_ERR_STATUS) || offset == integer'(REG_ERR_ENABLE);
      apb_read_only = offset == integer'(REG_ID) || offset == integer'(REG_BUILD);
    end else if (address < integer'(REG_PORT_BASE) + 8 * PORT_STRIDE) begin
      port = (address - integer'(REG_PORT_BASE)) / PORT_STRIDE;
      offset = address % PORT_STRIDE;
      apb_listed = offset <= integer'(PORT_OUTSTANDING);
      apb_read_only = offset == integer'(PORT_OUTSTANDING);
      apb_present = port < NUM_PORTS;
    end else if (address >= integer'(REG_NODE_BASE) &&
                 address < integer'(REG_NODE_BASE) + 8 * NUM_NODES * NODE_STRIDE) begin
      node_window = 1'b1;
      port = (address - integer'(REG_NODE_BASE)) / (NUM_NODES * NODE_STRIDE);
      node = (address / NODE_STRIDE) % NUM_NODES;
      offset = address % NODE_STRIDE;
      apb_listed = offset <= integer'(NODE_DEFICIT);
      apb_read_only = offset == integer'(NODE_DEFICIT);
      apb_present = port < NUM_PORTS;
      apb_quantum = offset == integer'(NODE_QUANTUM);
    end else if (address >= integer'(REG_QUEUE_BASE) &&
                 address < integer'(REG_QUEUE_BASE) + 64 * QUEUE_STRIDE) begin
      queue_window = 1'b1;
      port = (address - integer'(REG_QUEUE_BASE)) / (8 * QUEUE_STRIDE);
      queue = (address / QUEUE_STRIDE) % 8;
      offset = address % QUEUE_STRIDE;
      apb_listed = offset <= integer'(QUEUE_PAUSE);
      apb_read_only = offset >= integer'(QUEUE_COUNT);
      apb_present = port < NUM_PORTS && queue < NUM_PRIOS;
      apb_quantum = offset == integer'(QUEUE_QUANTUM);
    end

    // lock and present quantum of the addressed port, node or queue
    apb_locked = 1'b0;
    apb_quantum_now = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (p == port && cfg_port_enable[p] &&
          ((node_window && offset == integer'(NODE_CFG)) || (queue_window && offset == integer'(QUEUE_CFG))))
        apb_locked = 1'b1;
      for (int n = 0; n < NUM_NODES; n++) begin
        if (node_window && p == port && n == node)
          apb_quantum_now = APB_DATA_W'(cfg_node_quantum[(p*NUM_NODES+n)*QUANTUM_W+:QUANTUM_W]);
      end
      for (int q = 0; q < NUM_PRIOS; q++) begin
        if (queue_window && p == port && q == queue)
          apb_quantum_now = APB_DATA_W'(cfg_queue_quantum[(p*NUM_PRIOS+q)*QUANTUM_W+:QUANTUM_W]);
      end
    end

    lanes = '0;
    for (int lane = 0; lane < STRB_W; lane++) lanes[lane*8+:8] = {8{pstrb[lane]}};
    apb_quantum_value = (pwdata & lanes) | (apb_quantum_now & ~lanes);
    apb_clean_write = !apb_read_only && !apb_locked &&
        !(apb_quantum && (apb_quantum_value < APB_DATA_W'(QUANTUM_MIN) || apb_quantum_value > QUANTUM_TOP));
  end

  // pick of every port
  logic all_ports_pick;

  assign all_ports_pick = &arb_pick_valid;

  // cover points
  c_enq_lanes_meet_pick :
  cover property (@(posedge clk) disable iff (!rst_n) both_lanes_meet_pick);

  c_enq_refused_full :
  cover property (@(posedge clk) disable iff (!rst_n) refused_at_full);

  c_bucket_at_burst :
  cover property (@(posedge clk) disable iff (!rst_n) bucket_at_burst);

  c_bucket_below_zero :
  cover property (@(posedge clk) disable iff (!rst_n) bucket_below_zero);

  c_pfc_grant_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) pfc_on_stalled_grant);

  c_pfc_zero_time :
  cover property (@(posedge clk) disable iff (!rst_n) |(frame_load & frame_zero & timer_running));

  c_pause_clear_frame :
  cover property (@(posedge clk) disable iff (!rst_n) |(csr_pause_clear & ~frame_load & frame_paused));

  // sampled at the falling edge of the port reset, before the synchronizer clears the timers
  c_reset_in_pause :
  cover property (@(negedge rst_core_n) |frame_paused);

  c_apb_err_misaligned :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_done && pslverr && !apb_aligned && apb_listed && apb_present && (!pwrite || apb_clean_write));

  c_apb_err_unlisted :
  cover property (@(posedge clk) disable iff (!rst_n) apb_done && pslverr && apb_aligned && !apb_listed);

  c_apb_err_absent :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_done && pslverr && apb_aligned && apb_listed && !apb_present);

  c_apb_err_read_only :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_done && pslverr && apb_aligned && apb_listed && apb_present && pwrite && apb_read_only);

  c_apb_err_locked :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_done && pslverr && apb_aligned && apb_listed && apb_present && pwrite && apb_locked);

  c_apb_err_quantum_low :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_done && pslverr && apb_aligned && apb_listed && apb_present && pwrite && apb_quantum &&
      apb_quantum_value < APB_DATA_W'(QUANTUM_MIN));

  c_apb_err_quantum_high :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_done && pslverr && apb_aligned && apb_listed && apb_present && pwrite && apb_quantum &&
      apb_quantum_value > QUANTUM_TOP);

  c_all_ports_pick :
  cover property (@(posedge clk) disable iff (!rst_n) all_ports_pick);

endmodule

bind bv_sched_top bv_sched_cover #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_PRIOS(NUM_PRIOS),
    .NUM_CELLS(NUM_CELLS)
) u_bv_sched_cover (
    .clk              (clk_core),
    .rst_core_n       (rst_core_n),
    .rst_n            (rst_n),
    .enq0_valid       (enq0_valid),
    .enq0_ready       (enq0_ready),
    .enq0_port        (enq0_port),
    .enq0_queue       (enq0_queue),
    .enq1_valid       (enq1_valid),
    .enq1_ready       (enq1_ready),
    .enq1_port        (enq1_port),
    .enq1_queue       (enq1_queue),
    .grant_valid      (grant_valid),
    .grant_ready      (grant_ready),
    .rxpfc_valid      (rxpfc_valid),
    .rxpfc_ready      (rxpfc_ready),
    .rxpfc_class_en   (rxpfc_class_en),
    .rxpfc_time       (rxpfc_time),
    .psel             (psel),
    .penable          (penable),
    .pwrite           (pwrite),
    .paddr            (paddr),
    .pwdata           (pwdata),
    .pstrb            (pstrb),
    .pready           (pready),
    .pslverr          (pslverr),
    .arb_pick_valid   (arb_pick_valid),
    .arb_pick_queue   (arb_pick_queue),
    .backlog_count    (backlog_count),
    .cfg_port_enable  (cfg_port_enable),
    .cfg_node_quantum (cfg_node_quantum),
    .cfg_queue_quantum(cfg_queue_quantum),
    .cfg_shape_en     (cfg_shape_en),
    .cfg_burst        (cfg_burst),
    .shaper_tokens    (shaper_tokens),
    .pause_timer      (pause_timer),
    .csr_pause_clear  (csr_pause_clear)
);
