module bv_adm_dec #(
    parameter NUM_PORTS = 4,
    parameter NUM_PRIOS = 8,
    parameter NUM_CELLS = 16384
) (
    in_port,
    prio,
    out_port,
    queue,
    len,
    malformed,
    grp,
    que,
    in_pidx,
    out_pidx
);

  `include "bv_defs.vh"
  `include "bv_widths.vh"

  input wire [PORT_W-1:0] in_port;
  input wire [PRIO_W-1:0] prio;
  input wire [PORT_W-1:0] out_port;
  input wire [PRIO_W-1:0] queue;
  input wire [LEN_W-1:0] len;
  output wire malformed;
  output wire [GIDX_W-1:0] grp;
  output wire [QIDX_W-1:0] que;
  output wire [PIDX_W-1:0] in_pidx;
  output wire [PIDX_W-1:0] out_pidx;

  localparam INDEX_W = PORT_W + PRIO_W + 1;
  localparam [INDEX_W-1:0] PRIOS_WIDE = NUM_PRIOS[INDEX_W-1:0];
  localparam [PORT_W:0] PORT_LIMIT = NUM_PORTS[PORT_W:0];
  localparam [PRIO_W:0] PRIO_LIMIT = NUM_PRIOS[PRIO_W:0];

  wire in_port_ok;
  wire out_port_ok;
  wire prio_ok;
  wire queue_ok;

  // a field that covers its whole range needs no check
  generate
    if (NUM_PORTS >= (1 << PORT_W)) begin : g_all_ports
      assign in_port_ok  = 1'b1;
      assign out_port_ok = 1'b1;
    end else begin : g_some_ports
      assign in_port_ok  = {1'b0, in_port} < PORT_LIMIT;
      assign out_port_ok = {1'b0, out_port} < PORT_LIMIT;
    end

    if (NUM_PRIOS >= (1 << PRIO_W)) begin : g_all_prios
      assign prio_ok  = 1'b1;
      assign queue_ok = 1'b1;
    end else begin : g_some_prios
      assign prio_ok  = {1'b0, prio} < PRIO_LIMIT;
      assign queue_ok = {1'b0, queue} < PRIO_LIMIT;
    end
  endgenerate

  assign malformed = !(in_port_ok && out_port_ok && prio_ok && queue_ok && (len != {LEN_W{1'b0}}));

  // dense index port * NUM_PRIOS + priority, zero when malformed
  wire [INDEX_W-1:0] grp_wide = {{(PRIO_W + 1) {1'b0}}, in_port} * PRIOS_WIDE + {{(PORT_W + 1) {1'b0}}, prio};
  wire [INDEX_W-1:0] que_wide = {{(PRIO_W + 1) {1'b0}}, out_port} * PRIOS_WIDE + {{(PORT_W + 1) {1'b0}}, queue};

  assign grp = malformed ? {GIDX_W{1'b0}} : grp_wide[GIDX_W-1:0];
  assign que = malformed ? {QIDX_W{1'b0}} : que_wide[QIDX_W-1:0];
  assign in_pidx = malformed ? {PIDX_W{1'b0}} : in_port[PIDX_W-1:0];
  assign out_pidx = malformed ? {PIDX_W{1'b0}} : out_port[PIDX_W-1:0];

  // the upper index bits are zero for every index inside the build
  wire unused_high = &{1'b0, grp_wide[INDEX_W-1:GIDX_W], que_wide[INDEX_W-1:QIDX_W]};

endmodule
