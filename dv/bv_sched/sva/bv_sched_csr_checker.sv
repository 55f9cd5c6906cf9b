module bv_sched_csr_checker (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    pready,
    pslverr,
    err_status,
    err_enable,
    cfg_port_enable,
    cfg_pause_incr,
    cfg_overhead,
    cfg_node_strict,
    cfg_node_quantum,
    cfg_queue_strict,
    cfg_queue_node,
    cfg_queue_quantum,
    cfg_shape_en,
    cfg_rate,
    cfg_burst,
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

  localparam NUM_NODE_REGS = NUM_PORTS * NUM_NODES;
  localparam CFG_W = ERR_W + NUM_PORTS * (1 + INCR_W + OVERHEAD_W)
      + NUM_NODE_REGS * (1 + QUANTUM_W) + NUM_QUEUES * (1 + NODE_W + QUANTUM_W + 1 + RATE_W + BURST_W);

  input clk;
  input rst_n;
  input psel;
  input penable;
  input pwrite;
  input pready;
  input pslverr;
  input [ERR_W-1:0] err_status;
  input [ERR_W-1:0] err_enable;
  input [NUM_PORTS-1:0] cfg_port_enable;
  input [NUM_PORTS*INCR_W-1:0] cfg_pause_incr;
  input [NUM_PORTS*OVERHEAD_W-1:0] cfg_overhead;
  input [NUM_NODE_REGS-1:0] cfg_node_strict;
  input [NUM_NODE_REGS*QUANTUM_W-1:0] cfg_node_quantum;
  input [NUM_QUEUES-1:0] cfg_queue_strict;
  input [NUM_QUEUES*NODE_W-1:0] cfg_queue_node;
  input [NUM_QUEUES*QUANTUM_W-1:0] cfg_queue_quantum;
  input [NUM_QUEUES-1:0] cfg_shape_en;
  input [NUM_QUEUES*RATE_W-1:0] cfg_rate;
  input [NUM_QUEUES*BURST_W-1:0] cfg_burst;
  input [NUM_QUEUES-1:0] csr_pause_clear;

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

  // access cycles before pready, saturating at two
  wire in_access;
  reg [1:0] access_waited;

  assign in_access = psel && penable;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_waited <= 2'd0;
    end else if (!in_access || pready) begin
      access_waited <= 2'd0;
    end else if (access_waited != 2'd2) begin
      access_waited <= access_waited + 2'd1;
    end
  end

  a_pready_in_access :
  assert property (@(posedge clk) disable iff (!checking) pready |-> in_access)
  else $error("bv_sched_csr: pready outside an access phase");

  a_pready_not_first :
  assert property (@(posedge clk) disable iff (!checking) pready |-> (access_waited == 2'd1))
  else $error("bv_sched_csr: pready outside the second access cycle");

  a_pready_second :
  assert property (@(posedge clk) disable iff (!checking)
      in_access && (access_waited == 2'd1) |-> pready)
  else $error("bv_sched_csr: pready low in the second access cycle");

  a_pready_one_cycle :
  assert property (@(posedge clk) disable iff (!checking) pready |=> !pready)
  else $error("bv_sched_csr: pready high for more than one cycle");

  a_pslverr_with_pready :
  assert property (@(posedge clk) disable iff (!checking) pslverr |-> pready)
  else $error("bv_sched_csr: pslverr without pready");

  // every register, error status apart because its events keep running
  wire [CFG_W-1:0] config_now;

  assign config_now = {
    err_enable,
    cfg_port_enable,
    cfg_pause_incr,
    cfg_overhead,
    cfg_node_strict,
    cfg_node_quantum,
    cfg_queue_strict,
    cfg_queue_node,
    cfg_queue_quantum,
    cfg_shape_en,
    cfg_rate,
    cfg_burst
  };

  wire rejected_write;
  reg rejected_prev;
  reg [CFG_W-1:0] config_prev;
  reg [ERR_W-1:0] err_status_prev;

  assign rejected_write = pready && pslverr && pwrite;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rejected_prev <= 1'b0;
      config_prev <= {CFG_W{1'b0}};
      err_status_prev <= {ERR_W{1'b0}};
    end else begin
      rejected_prev <= rejected_write;
      config_prev <= config_now;
      err_status_prev <= err_status;
    end
  end

  a_rejected_write_holds :
  assert property (@(posedge clk) disable iff (!checking)
      rejected_prev |-> (config_now == config_prev))
  else $error("bv_sched_csr: a rejected write changed a register");

  a_rejected_write_clears_nothing :
  assert property (@(posedge clk) disable iff (!checking)
      rejected_prev |-> ((err_status_prev & ~err_status) == {ERR_W{1'b0}}))
  else $error("bv_sched_csr: a rejected write cleared an error bit");

  a_rejected_write_no_pause_clear :
  assert property (@(posedge clk) disable iff (!checking)
      rejected_write |-> (csr_pause_clear == {NUM_QUEUES{1'b0}}))
  else $error("bv_sched_csr: a rejected write cleared a pause timer");

  // pause clears come only at the completing edge of a write
  a_pause_clear_on_write :
  assert property (@(posedge clk) disable iff (!checking)
      (csr_pause_clear != {NUM_QUEUES{1'b0}}) |-> pready && pwrite && !pslverr)
  else $error("bv_sched_csr: pause clear outside a completing write");

endmodule

bind bv_sched_csr bv_sched_csr_checker #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_PRIOS(NUM_PRIOS),
    .NUM_CELLS(NUM_CELLS)
) u_bv_sched_csr_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .psel             (psel),
    .penable          (penable),
    .pwrite           (pwrite),
    .pready           (pready),
    .pslverr          (pslverr),
    .err_status       (err_status),
    .err_enable       (err_enable),
    .cfg_port_enable  (cfg_port_enable),
    .cfg_pause_incr   (cfg_pause_incr),
    .cfg_overhead     (cfg_overhead),
    .cfg_node_strict  (cfg_node_strict),
    .cfg_node_quantum (cfg_node_quantum),
    .cfg_queue_strict (cfg_queue_strict),
    .cfg_queue_node   (cfg_queue_node),
    .cfg_queue_quantum(cfg_queue_quantum),
    .cfg_shape_en     (cfg_shape_en),
    .cfg_rate         (cfg_rate),
    .cfg_burst        (cfg_burst),
    .csr_pause_clear  (csr_pause_clear)
);
