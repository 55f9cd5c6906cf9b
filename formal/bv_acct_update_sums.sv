module bv_acct_update_sums #(
    parameter NUM_PORTS = 2,
    parameter NUM_PRIOS = 2,
    parameter NUM_CELLS = 32,
    parameter SUM_W = 12
) (
    gr,
    gs,
    gh,
    qr,
    qs,
    in_total,
    out_total,
    us,
    uh,
    osh,
    gr_cells,
    views_equal,
    in_totals_equal,
    out_totals_equal,
    ports_equal,
    pools_equal,
    total_bounded,
    counts_bounded
);

  localparam NUM_GROUPS = NUM_PORTS * NUM_PRIOS;
  localparam NUM_QUEUES = NUM_PORTS * NUM_PRIOS;
  localparam [SUM_W-1:0] CELLS = NUM_CELLS;

  input wire [NUM_GROUPS*SUM_W-1:0] gr;
  input wire [NUM_GROUPS*SUM_W-1:0] gs;
  input wire [NUM_GROUPS*SUM_W-1:0] gh;
  input wire [NUM_QUEUES*SUM_W-1:0] qr;
  input wire [NUM_QUEUES*SUM_W-1:0] qs;
  input wire [NUM_PORTS*SUM_W-1:0] in_total;
  input wire [NUM_PORTS*SUM_W-1:0] out_total;
  input wire [SUM_W-1:0] us;
  input wire [SUM_W-1:0] uh;
  input wire [SUM_W-1:0] osh;
  output reg [SUM_W-1:0] gr_cells;
  output wire views_equal;
  output wire in_totals_equal;
  output wire out_totals_equal;
  output reg ports_equal;
  output wire pools_equal;
  output wire total_bounded;
  output reg counts_bounded;

  // sums of the two views, their port totals and the pools
  reg [SUM_W-1:0] group_cells;
  reg [SUM_W-1:0] queue_cells;
  reg [SUM_W-1:0] in_cells;
  reg [SUM_W-1:0] out_cells;
  reg [SUM_W-1:0] gs_cells;
  reg [SUM_W-1:0] gh_cells;
  reg [SUM_W-1:0] qs_cells;
  reg [SUM_W-1:0] port_cells;

  always @(*) begin
    gr_cells = {SUM_W{1'b0}};
    gs_cells = {SUM_W{1'b0}};
    gh_cells = {SUM_W{1'b0}};
    queue_cells = {SUM_W{1'b0}};
    qs_cells = {SUM_W{1'b0}};
    in_cells = {SUM_W{1'b0}};
    out_cells = {SUM_W{1'b0}};
    for (int grp = 0; grp < NUM_GROUPS; grp++) begin
      gr_cells = gr_cells + gr[SUM_W*grp+:SUM_W];
      gs_cells = gs_cells + gs[SUM_W*grp+:SUM_W];
      gh_cells = gh_cells + gh[SUM_W*grp+:SUM_W];
    end
    group_cells = gr_cells + gs_cells + gh_cells;
    for (int que = 0; que < NUM_QUEUES; que++) begin
      queue_cells = queue_cells + qr[SUM_W*que+:SUM_W] + qs[SUM_W*que+:SUM_W];
      qs_cells = qs_cells + qs[SUM_W*que+:SUM_W];
    end

    ports_equal = 1'b1;
    for (int port = 0; port < NUM_PORTS; port++) begin
      in_cells  = in_cells + in_total[SUM_W*port+:SUM_W];
      out_cells = out_cells + out_total[SUM_W*port+:SUM_W];
      port_cells = {SUM_W{1'b0}};
      for (int prio = 0; prio < NUM_PRIOS; prio++) begin
        port_cells = port_cells + gr[SUM_W*(port*NUM_PRIOS+prio)+:SUM_W] +
            gs[SUM_W*(port*NUM_PRIOS+prio)+:SUM_W] + gh[SUM_W*(port*NUM_PRIOS+prio)+:SUM_W];
      end
      ports_equal = ports_equal && port_cells == in_total[SUM_W*port+:SUM_W];
      port_cells  = {SUM_W{1'b0}};
      for (int prio = 0; prio < NUM_PRIOS; prio++) begin
        port_cells = port_cells + qr[SUM_W*(port*NUM_PRIOS+prio)+:SUM_W] +
            qs[SUM_W*(port*NUM_PRIOS+prio)+:SUM_W];
      end
      ports_equal = ports_equal && port_cells == out_total[SUM_W*port+:SUM_W];
    end

    // every count at most NUM_CELLS
    counts_bounded = us <= CELLS && uh <= CELLS && osh <= CELLS;
    for (int grp = 0; grp < NUM_GROUPS; grp++) begin
      counts_bounded = counts_bounded && gr[SUM_W*grp+:SUM_W] <= CELLS &&
          gs[SUM_W*grp+:SUM_W] <= CELLS && gh[SUM_W*grp+:SUM_W] <= CELLS;
    end
    for (int que = 0; que < NUM_QUEUES; que++) begin
      counts_bounded = counts_bounded && qr[SUM_W*que+:SUM_W] <= CELLS &&
          qs[SUM_W*que+:SUM_W] <= CELLS;
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      counts_bounded = counts_bounded && in_total[SUM_W*port+:SUM_W] <= CELLS &&
          out_total[SUM_W*port+:SUM_W] <= CELLS;
    end
  end

  assign views_equal = group_cells == queue_cells;
  assign in_totals_equal = in_cells == group_cells;
  assign out_totals_equal = out_cells == queue_cells;
  assign pools_equal = gs_cells == us && gh_cells == uh && qs_cells == osh;
  assign total_bounded = group_cells <= CELLS;

endmodule
