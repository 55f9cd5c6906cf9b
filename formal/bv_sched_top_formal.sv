module bv_sched_top_formal (
    clk_core,
    rst_core_n,
    enq0_valid,
    enq0_port,
    enq0_queue,
    enq1_valid,
    enq1_port,
    enq1_queue,
    grant_ready,
    rpt_valid,
    rpt_len,
    rxpfc_valid,
    rxpfc_class_en,
    rxpfc_time,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot
);

  // 0 checks the picks with free inputs, 1 the pause clears under the APB4 protocol
  parameter CHECK = 0;
  localparam NUM_PORTS = 2;
  localparam NUM_PRIOS = 4;
  localparam NUM_CELLS = 15;

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_sched_defs.vh"
  `include "bv_sched_widths.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [31:0] PRIOS_WORD = NUM_PRIOS;
  localparam [APB_ADDR_W-1:0] PAUSE_CLEAR_BASE = REG_PORT_BASE + PORT_PAUSE_CLEAR;

  input wire clk_core;
  input wire rst_core_n;
  input wire enq0_valid;
  input wire [PORT_W-1:0] enq0_port;
  input wire [QUEUE_W-1:0] enq0_queue;
  input wire enq1_valid;
  input wire [PORT_W-1:0] enq1_port;
  input wire [QUEUE_W-1:0] enq1_queue;
  input wire [NUM_PORTS-1:0] grant_ready;
  input wire [NUM_PORTS-1:0] rpt_valid;
  input wire [NUM_PORTS*LEN_W-1:0] rpt_len;
  input wire [NUM_PORTS-1:0] rxpfc_valid;
  input wire [NUM_PORTS*PFC_CLASSES-1:0] rxpfc_class_en;
  input wire [NUM_PORTS*PFC_CLASSES*PAUSE_W-1:0] rxpfc_time;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [APB_ADDR_W-1:0] paddr;
  input wire [APB_DATA_W-1:0] pwdata;
  input wire [3:0] pstrb;
  input wire [2:0] pprot;

  wire irq;
  wire enq0_ready;
  wire enq1_ready;
  wire [NUM_PORTS-1:0] grant_valid;
  wire [NUM_PORTS*QUEUE_W-1:0] grant_queue;
  wire [NUM_PORTS-1:0] rpt_ready;
  wire [NUM_PORTS-1:0] rxpfc_ready;
  wire [APB_DATA_W-1:0] prdata;
  wire pready;
  wire pslverr;

  bv_sched_top #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PRIOS(NUM_PRIOS),
      .NUM_CELLS(NUM_CELLS)
  ) u_top (
      .clk_core      (clk_core),
      .rst_core_n    (rst_core_n),
      .irq           (irq),
      .enq0_valid    (enq0_valid),
      .enq0_ready    (enq0_ready),
      .enq0_port     (enq0_port),
      .enq0_queue    (enq0_queue),
      .enq1_valid    (enq1_valid),
      .enq1_ready    (enq1_ready),
      .enq1_port     (enq1_port),
      .enq1_queue    (enq1_queue),
      .grant_valid   (grant_valid),
      .grant_ready   (grant_ready),
      .grant_queue   (grant_queue),
      .rpt_valid     (rpt_valid),
      .rpt_ready     (rpt_ready),
      .rpt_len       (rpt_len),
      .rxpfc_valid   (rxpfc_valid),
      .rxpfc_ready   (rxpfc_ready),
      .rxpfc_class_en(rxpfc_class_en),
      .rxpfc_time    (rxpfc_time),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr)
  );

  // reset in the first cycle only
  reg started = 1'b0;

  always @(posedge clk_core) begin
    started <= 1'b1;
  end

  always @(*) begin
    if (!started) begin
      assume (!rst_core_n);
    end else begin
      assume (rst_core_n);
    end
  end

  // the state the arbiters read, taken inside the top level
  wire checking = started && u_top.rst_n;
  wire [NUM_PORTS-1:0] pick_valid = u_top.arb_pick_valid;
  wire [NUM_PORTS*QUEUE_W-1:0] pick_queue = u_top.arb_pick_queue;
  wire [NUM_PORTS-1:0] port_enable = u_top.cfg_port_enable;
  wire [NUM_QUEUES*CNT_W-1:0] count = u_top.backlog_count;
  wire [NUM_QUEUES-1:0] nonempty = u_top.backlog_nonempty;
  wire [NUM_QUEUES*PAUSE_W-1:0] timer = u_top.pause_timer;
  wire [NUM_QUEUES-1:0] paused = u_top.pause_paused;
  wire [NUM_QUEUES-1:0] shape_en = u_top.cfg_shape_en;
  wire [NUM_QUEUES*TOKEN_W-1:0] tokens = u_top.shaper_tokens;

  genvar port;
  genvar prio;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
      wire [QUEUE_W-1:0] queue = pick_queue[port*QUEUE_W+:QUEUE_W];
      wire [ QIDX_W-1:0] index = port * NUM_PRIOS + queue[QIDX_W-1:0];

      // a pick is of a queue with packets, not paused, conforming, on an enabled port
      always @(*) begin
        if (CHECK == 0 && checking && pick_valid[port]) begin
          assert ({{(32 - QUEUE_W) {1'b0}}, queue} < PRIOS_WORD);
          assert (count[index*CNT_W+:CNT_W] != {CNT_W{1'b0}});
          assert (timer[index*PAUSE_W+:PAUSE_W] == {PAUSE_W{1'b0}});
          assert (!shape_en[index] || !tokens[index*TOKEN_W+TOKEN_W-1]);
          assert (port_enable[port]);
        end
      end

      // a frame taken at an edge sets the timers it names in the next cycle
      for (prio = 0; prio < NUM_PRIOS; prio = prio + 1) begin : g_prio
        localparam CLASS = port * PFC_CLASSES + prio;
        localparam QUEUE = port * NUM_PRIOS + prio;

        reg loaded;
        reg [PAUSE_W-1:0] frame_time;

        always @(posedge clk_core) begin
          loaded <= rxpfc_valid[port] && rxpfc_ready[port] && rxpfc_class_en[CLASS];
          frame_time <= rxpfc_time[CLASS*PAUSE_W+:PAUSE_W];
        end

        always @(*) begin
          if (CHECK == 0 && checking && loaded) begin
            assert (timer[QUEUE*PAUSE_W+:PAUSE_W] == frame_time);
          end
        end
      end
    end
  endgenerate

  // eligibility flags follow the count and the timer
  always @(*) begin
    if (CHECK == 0 && checking) begin
      for (integer i = 0; i < NUM_QUEUES; i = i + 1) begin
        assert (nonempty[i] == (count[i*CNT_W+:CNT_W] != {CNT_W{1'b0}}));
        assert (paused[i] == (timer[i*PAUSE_W+:PAUSE_W] != {PAUSE_W{1'b0}}));
      end
    end
  end

  // a master holds its access until pready, as APB4 requires
  reg waiting = 1'b0;
  reg [APB_ADDR_W-1:0] held_addr;
  reg held_write;
  reg [APB_DATA_W-1:0] held_data;
  reg [3:0] held_strb;

  always @(posedge clk_core) begin
    waiting <= psel && penable && !pready;
    held_addr <= paddr;
    held_write <= pwrite;
    held_data <= pwdata;
    held_strb <= pstrb;
  end

  always @(*) begin
    if (CHECK == 1 && waiting) begin
      assume (psel && penable);
      assume (paddr == held_addr && pwrite == held_write);
      assume (pwdata == held_data && pstrb == held_strb);
    end
  end

  // a timer clears only at the completing edge of a write of one to its PAUSE_CLEAR bit
  wire [NUM_QUEUES-1:0] pause_clear = u_top.csr_pause_clear;
  wire completing_write = psel && penable && pready && pwrite;

  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_clear
      localparam [APB_ADDR_W-1:0] ADDR = PAUSE_CLEAR_BASE + port * PORT_STRIDE;

      for (prio = 0; prio < NUM_PRIOS; prio = prio + 1) begin : g_prio
        always @(*) begin
          if (CHECK == 1 && checking && pause_clear[port*NUM_PRIOS+prio]) begin
            assert (completing_write && paddr == ADDR && pstrb[0] && pwdata[prio]);
          end
        end
      end
    end
  endgenerate

endmodule
