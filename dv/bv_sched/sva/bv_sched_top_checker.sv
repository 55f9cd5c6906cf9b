module bv_sched_top_checker (
    clk,
    rst_core_n,
    rst_n,
    enq0_ready,
    enq1_ready,
    rpt_ready,
    rxpfc_valid,
    rxpfc_ready,
    rxpfc_class_en,
    rxpfc_time,
    grant_valid,
    grant_ready,
    grant_queue,
    cfg_port_enable,
    cfg_shape_en,
    backlog_nonempty,
    backlog_count,
    pause_paused,
    pause_timer,
    shaper_tokens,
    arb_pick_valid,
    arb_pick_queue,
    csr_pause_clear,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pready
);

  parameter NUM_PORTS = 4;
  parameter NUM_PRIOS = 8;
  parameter NUM_CELLS = 16384;

  // shared include, most of its constants belong to other units
  /* verilator lint_off UNUSEDPARAM */
  `include "bv_sched_defs.vh"
  `include "bv_sched_widths.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam READY_W = 2 + 2 * NUM_PORTS;
  localparam [31:0] PRIOS_WORD = NUM_PRIOS;
  localparam [APB_ADDR_W-1:0] PAUSE_CLEAR_BASE = REG_PORT_BASE + PORT_PAUSE_CLEAR;

  input clk;
  input rst_core_n;
  input rst_n;
  input enq0_ready;
  input enq1_ready;
  input [NUM_PORTS-1:0] rpt_ready;
  input [NUM_PORTS-1:0] rxpfc_valid;
  input [NUM_PORTS-1:0] rxpfc_ready;
  input [NUM_PORTS*PFC_CLASSES-1:0] rxpfc_class_en;
  input [NUM_PORTS*PFC_CLASSES*PAUSE_W-1:0] rxpfc_time;
  input [NUM_PORTS-1:0] grant_valid;
  input [NUM_PORTS-1:0] grant_ready;
  input [NUM_PORTS*QUEUE_W-1:0] grant_queue;
  input [NUM_PORTS-1:0] cfg_port_enable;
  input [NUM_QUEUES-1:0] cfg_shape_en;
  input [NUM_QUEUES-1:0] backlog_nonempty;
  input [NUM_QUEUES*CNT_W-1:0] backlog_count;
  input [NUM_QUEUES-1:0] pause_paused;
  input [NUM_QUEUES*PAUSE_W-1:0] pause_timer;
  input [NUM_QUEUES*TOKEN_W-1:0] shaper_tokens;
  input [NUM_PORTS-1:0] arb_pick_valid;
  input [NUM_PORTS*QUEUE_W-1:0] arb_pick_queue;
  input [NUM_QUEUES-1:0] csr_pause_clear;
  input psel;
  input penable;
  input pwrite;
  input [APB_ADDR_W-1:0] paddr;
  input [APB_DATA_W-1:0] pwdata;
  input [3:0] pstrb;
  input pready;

  // nothing is checked before the first reset, because flops start random in simulation
  reg reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  wire checking;

  assign checking = rst_n && reset_seen;

  wire [READY_W-1:0] readies;

  assign readies = {rxpfc_ready, rpt_ready, enq1_ready, enq0_ready};

  // reset holds every ready, pready and grant low
  a_quiet_in_reset :
  assert property (@(posedge clk) disable iff (!reset_seen)
      !rst_n |-> (readies == {READY_W{1'b0}}) && !pready && (grant_valid == {NUM_PORTS{1'b0}}))
  else $error("bv_sched_top: ready, pready or grant_valid high in reset");

  // edges seen since rst_core_n rose, counted from the port rather than the synchronizer
  reg [1:0] edges_since_release;
  reg core_reset_seen;

  initial core_reset_seen = 1'b0;

  always @(posedge clk or negedge rst_core_n) begin
    if (!rst_core_n) begin
      edges_since_release <= 2'd0;
      core_reset_seen <= 1'b1;
    end else if (edges_since_release != 2'd3) begin
      edges_since_release <= edges_since_release + 2'd1;
    end
  end

  a_ready_third_edge :
  assert property (@(posedge clk) disable iff (!core_reset_seen || !rst_core_n)
      (edges_since_release == 2'd3) ? (readies == {READY_W{1'b1}}) : (readies == {READY_W{1'b0}}))
  else
    $error(
        "bv_sched_top: input readies %b, %0d edges after rst_core_n rose",
        readies,
        edges_since_release
    );

  // grant payload of the previous cycle, kept in plain registers rather than $past
  reg [NUM_PORTS-1:0] grant_stalled;
  reg [NUM_PORTS*QUEUE_W-1:0] grant_queue_prev;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_stalled <= {NUM_PORTS{1'b0}};
      grant_queue_prev <= {NUM_PORTS * QUEUE_W{1'b0}};
    end else begin
      grant_stalled <= grant_valid & ~grant_ready;
      grant_queue_prev <= grant_queue;
    end
  end

  genvar port;
  genvar prio;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
      a_grant_holds :
      assert property (@(posedge clk) disable iff (!checking)
          grant_stalled[port] |-> grant_valid[port]
          && (grant_queue[port*QUEUE_W+:QUEUE_W] == grant_queue_prev[port*QUEUE_W+:QUEUE_W]))
      else $error("bv_sched_top: grant of port %0d changed before it was taken", port);

      wire [QUEUE_W-1:0] queue = arb_pick_queue[port*QUEUE_W+:QUEUE_W];
      wire in_range = ({{(32 - QUEUE_W) {1'b0}}, queue} < PRIOS_WORD);
      // an index past the port's queues is reported by a_pick_range alone
      wire [31:0] index = port * NUM_PRIOS + (in_range ? integer'(queue) : 0);

      // a pick is of a queue with packets, not paused, conforming, on an enabled port
      a_pick_range :
      assert property (@(posedge clk) disable iff (!checking) arb_pick_valid[port] |-> in_range)
      else $error("bv_sched_top: port %0d picked queue %0d", port, queue);

      a_pick_count :
      assert property (@(posedge clk) disable iff (!checking)
          arb_pick_valid[port] |-> backlog_count[index*CNT_W+:CNT_W] != {CNT_W{1'b0}})
      else $error("bv_sched_top: port %0d picked queue %0d with a count of zero", port, queue);

      a_pick_unpaused :
      assert property (@(posedge clk) disable iff (!checking)
          arb_pick_valid[port] |-> pause_timer[index*PAUSE_W+:PAUSE_W] == {PAUSE_W{1'b0}})
      else
        $error(
            "bv_sched_top: port %0d picked queue %0d with its pause timer at %0d",
            port,
            queue,
            pause_timer[index*PAUSE_W+:PAUSE_W]
        );

      a_pick_conform :
      assert property (@(posedge clk) disable iff (!checking)
          arb_pick_valid[port] |-> !cfg_shape_en[index] || !shaper_tokens[index*TOKEN_W+TOKEN_W-1])
      else $error("bv_sched_top: port %0d picked queue %0d with negative tokens", port, queue);

      a_pick_enabled :
      assert property (@(posedge clk) disable iff (!checking)
          arb_pick_valid[port] |-> cfg_port_enable[port])
      else $error("bv_sched_top: port %0d picked while disabled", port);

      // a frame taken at an edge sets the timers it names in the next cycle
      for (prio = 0; prio < NUM_PRIOS; prio = prio + 1) begin : g_prio
        localparam CLASS = port * PFC_CLASSES + prio;
        localparam QUEUE = port * NUM_PRIOS + prio;

        reg loaded;
        reg [PAUSE_W-1:0] frame_time;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            loaded <= 1'b0;
          end else begin
            loaded <= rxpfc_valid[port] && rxpfc_ready[port] && rxpfc_class_en[CLASS];
          end
        end

        always @(posedge clk) begin
          frame_time <= rxpfc_time[CLASS*PAUSE_W+:PAUSE_W];
        end

        a_frame_loads :
        assert property (@(posedge clk) disable iff (!checking)
            loaded |-> pause_timer[QUEUE*PAUSE_W+:PAUSE_W] == frame_time)
        else
          $error(
              "bv_sched_top: port %0d priority %0d timer %0d after a frame of %0d",
              port,
              prio,
              pause_timer[QUEUE*PAUSE_W+:PAUSE_W],
              frame_time
          );
      end
    end
  endgenerate

  // a timer clears only at the completing edge of a write of one to its PAUSE_CLEAR bit
  wire completing_write = psel && penable && pready && pwrite;

  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_clear
      localparam [APB_ADDR_W-1:0] ADDR = PAUSE_CLEAR_BASE + port * PORT_STRIDE;

      for (prio = 0; prio < NUM_PRIOS; prio = prio + 1) begin : g_prio
        a_pause_clear_write :
        assert property (@(posedge clk) disable iff (!checking)
            csr_pause_clear[port*NUM_PRIOS+prio] |->
            completing_write && paddr == ADDR && pstrb[0] && pwdata[prio])
        else $error("bv_sched_top: port %0d priority %0d cleared without its write", port, prio);
      end
    end
  endgenerate

  // eligibility flags follow the count and the timer
  genvar i;
  generate
    for (i = 0; i < NUM_QUEUES; i = i + 1) begin : g_queue
      a_nonempty_count :
      assert property (@(posedge clk) disable iff (!checking)
          backlog_nonempty[i] == (backlog_count[i*CNT_W+:CNT_W] != {CNT_W{1'b0}}))
      else $error("bv_sched_top: queue %0d nonempty flag off its count", i);

      a_paused_timer :
      assert property (@(posedge clk) disable iff (!checking)
          pause_paused[i] == (pause_timer[i*PAUSE_W+:PAUSE_W] != {PAUSE_W{1'b0}}))
      else $error("bv_sched_top: queue %0d paused flag off its timer", i);
    end
  endgenerate

endmodule

bind bv_sched_top bv_sched_top_checker #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_PRIOS(NUM_PRIOS),
    .NUM_CELLS(NUM_CELLS)
) u_bv_sched_top_checker (
    .clk             (clk_core),
    .rst_core_n      (rst_core_n),
    .rst_n           (rst_n),
    .enq0_ready      (enq0_ready),
    .enq1_ready      (enq1_ready),
    .rpt_ready       (rpt_ready),
    .rxpfc_valid     (rxpfc_valid),
    .rxpfc_ready     (rxpfc_ready),
    .rxpfc_class_en  (rxpfc_class_en),
    .rxpfc_time      (rxpfc_time),
    .grant_valid     (grant_valid),
    .grant_ready     (grant_ready),
    .grant_queue     (grant_queue),
    .cfg_port_enable (cfg_port_enable),
    .cfg_shape_en    (cfg_shape_en),
    .backlog_nonempty(backlog_nonempty),
    .backlog_count   (backlog_count),
    .pause_paused    (pause_paused),
    .pause_timer     (pause_timer),
    .shaper_tokens   (shaper_tokens),
    .arb_pick_valid  (arb_pick_valid),
    .arb_pick_queue  (arb_pick_queue),
    .csr_pause_clear (csr_pause_clear),
    .psel            (psel),
    .penable         (penable),
    .pwrite          (pwrite),
    .paddr           (paddr),
    .pwdata          (pwdata),
    .pstrb           (pstrb),
    .pready          (pready)
);
