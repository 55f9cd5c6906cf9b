module bv_lane_formal #(
    parameter TAG_W = 16,
    parameter LATENCY = 4,
    parameter READY_ONLY = 0,
    parameter STORE_DEPTH = 5,
    parameter PTR_W = 3,
    parameter COUNT_W = 3,
    parameter CREDIT_W = 3
) (
    clk,
    rst_n,
    pick,
    in_valid,
    in_ready,
    in_tag,
    out_valid,
    out_ready,
    out_tag,
    ready_due,
    init_seen,
    stage_valid,
    stage_tag,
    head_valid,
    head_tag,
    store_tag,
    rd_ptr,
    wr_ptr,
    store_count,
    credits_used
);

  // sequence numbers wrap, so every request in flight must fit in their window
  localparam SEQ_W = 5;
  localparam AGE_W = $clog2(LATENCY + 1);
  localparam [AGE_W-1:0] AGE_DUE = LATENCY;
  localparam [SEQ_W-1:0] IN_FLIGHT_MAX = {SEQ_W{1'b1}} - 1'b1;

  // the lane holds one request per stage before its output fifo
  localparam STAGES = LATENCY;
  localparam [SEQ_W-1:0] OUT_DEPTH = STORE_DEPTH + 1;
  localparam [PTR_W-1:0] LAST_SLOT = STORE_DEPTH - 1;

  input wire clk;
  input wire rst_n;
  input wire pick;
  input wire in_valid;
  input wire in_ready;
  input wire [TAG_W-1:0] in_tag;
  input wire out_valid;
  input wire out_ready;
  input wire [TAG_W-1:0] out_tag;
  input wire ready_due;
  input wire init_seen;
  input wire [STAGES-1:0] stage_valid;
  input wire [STAGES*TAG_W-1:0] stage_tag;
  input wire head_valid;
  input wire [TAG_W-1:0] head_tag;
  input wire [STORE_DEPTH*TAG_W-1:0] store_tag;
  input wire [PTR_W-1:0] rd_ptr;
  input wire [PTR_W-1:0] wr_ptr;
  input wire [COUNT_W-1:0] store_count;
  input wire [CREDIT_W-1:0] credits_used;

  wire accept = in_valid && in_ready;
  wire take = out_valid && out_ready;

  // requests accepted and answers taken, modulo 2^SEQ_W
  reg [SEQ_W-1:0] accepted;
  reg [SEQ_W-1:0] taken;

  wire [SEQ_W-1:0] outstanding = accepted - taken;

  // one request picked at its acceptance and followed to its answer
  reg watching;
  reg [SEQ_W-1:0] watch_seq;
  reg [TAG_W-1:0] watch_tag;
  reg [AGE_W-1:0] watch_age;

  wire [SEQ_W-1:0] watch_place = watch_seq - taken;
  wire at_head = watching && watch_place == {SEQ_W{1'b0}};
  wire due = watch_age == AGE_DUE;

  // output ready in every cycle since reset
  reg out_always_ready;
  reg checking;

  always @(posedge clk) begin
    if (!rst_n) begin
      accepted <= {SEQ_W{1'b0}};
      taken <= {SEQ_W{1'b0}};
      watching <= 1'b0;
      watch_seq <= {SEQ_W{1'b0}};
      watch_tag <= {TAG_W{1'b0}};
      watch_age <= {AGE_W{1'b0}};
      out_always_ready <= 1'b1;
      checking <= 1'b0;
    end else begin
      accepted <= accepted + {{(SEQ_W - 1) {1'b0}}, accept};
      taken <= taken + {{(SEQ_W - 1) {1'b0}}, take};
      if (!watching) begin
        if (accept && pick) begin
          watching  <= 1'b1;
          watch_seq <= accepted;
          watch_tag <= in_tag;
          watch_age <= {AGE_W{1'b0}};
        end
      end else begin
        if (at_head && take) begin
          watching <= 1'b0;
        end
        if (!due) begin
          watch_age <= watch_age + 1'b1;
        end
      end
      out_always_ready <= out_always_ready && out_ready;
      checking <= 1'b1;
    end
  end

  // requests held by the lane, in the stages and in the output fifo
  reg [SEQ_W-1:0] in_stages;
  reg [SEQ_W-1:0] ahead_in_stages;
  reg [SEQ_W-1:0] in_fifo;
  reg [TAG_W-1:0] watch_stage_tag;
  reg watch_stage_valid;
  reg [PTR_W:0] watch_slot;
  reg [TAG_W-1:0] watch_fifo_tag;

  always @(*) begin
    in_stages = {SEQ_W{1'b0}};
    ahead_in_stages = {SEQ_W{1'b0}};
    watch_stage_valid = 1'b0;
    watch_stage_tag = {TAG_W{1'b0}};
    for (int stage = 0; stage < STAGES; stage++) begin
      in_stages = in_stages + {{(SEQ_W - 1) {1'b0}}, stage_valid[stage]};
      if (stage > watch_age) begin
        ahead_in_stages = ahead_in_stages + {{(SEQ_W - 1) {1'b0}}, stage_valid[stage]};
      end
      if (stage == watch_age) begin
        watch_stage_valid = stage_valid[stage];
        watch_stage_tag   = stage_tag[TAG_W*stage+:TAG_W];
      end
    end
    in_fifo = {{(SEQ_W - 1) {1'b0}}, head_valid} + {{(SEQ_W - COUNT_W) {1'b0}}, store_count};

    // slot of the picked request behind the head
    watch_slot = {1'b0, rd_ptr} + watch_place[PTR_W:0] - 1'b1;
    if (watch_slot >= STORE_DEPTH) begin
      watch_slot = watch_slot - STORE_DEPTH;
    end
    watch_fifo_tag = head_tag;
    for (int slot = 0; slot < STORE_DEPTH; slot++) begin
      if (watch_place != {SEQ_W{1'b0}} && watch_slot == slot) begin
        watch_fifo_tag = store_tag[TAG_W*slot+:TAG_W];
      end
    end
  end

  wire [PTR_W:0] wr_slot = ({1'b0, rd_ptr} + store_count >= STORE_DEPTH) ?
      {1'b0, rd_ptr} + store_count - STORE_DEPTH : {1'b0, rd_ptr} + store_count;

  always @(*) begin
    if (checking && rst_n) begin
      if (READY_ONLY) begin
        // ready after reset while the output takes every answer
        assert (!out_always_ready || !ready_due || in_ready);
      end else begin
        // no answer without a request, and the requests in flight within the window
        assert (!out_valid || outstanding != {SEQ_W{1'b0}});
        assert (outstanding <= IN_FLIGHT_MAX);

        // the picked request answers in its turn, not before its latency and not after it
        assert (!at_head || due || !out_valid);
        assert (!at_head || !due || (out_valid && out_tag == watch_tag));

        // once the statistics bank is ready, ready stays high while the output takes every answer
        assert (!out_always_ready || !init_seen || in_ready);

        // helpers: the credits count the requests held, stage by stage and in the fifo
        assert ({{(SEQ_W - CREDIT_W) {1'b0}}, credits_used} == outstanding);
        assert (outstanding == in_stages + in_fifo);
        assert (outstanding <= OUT_DEPTH);
        assert (!in_ready || outstanding < OUT_DEPTH);
        assert (out_valid == head_valid);

        // helpers: fifo pointers
        assert (rd_ptr <= LAST_SLOT && wr_ptr <= LAST_SLOT && store_count <= STORE_DEPTH);
        assert (wr_slot[PTR_W-1:0] == wr_ptr && (head_valid || store_count == 0));
        assert (!out_always_ready || store_count == 0);

        // helpers: where the picked request is
        assert (!watching || due || (watch_stage_valid && watch_stage_tag == watch_tag &&
                                     watch_place == in_fifo + ahead_in_stages));
        assert (!watching || !due || (watch_place < in_fifo && watch_fifo_tag == watch_tag));
      end
    end
  end

endmodule
