module bv_adm_enq_window #(
    parameter ROOM_W = 13,
    parameter PART_W = 7
) (
    enq_len_s2,
    enq_len_pair_s2,
    enq_live_s2,
    enq_lossless_s2,
    enq_room_gr_s2,
    enq_room_gs_s2,
    enq_room_gh_s2,
    enq_room_qr_s2,
    enq_room_qs_s2,
    pool_room_us_s2,
    pool_room_uh_s2,
    enq_same_grp_s2,
    in_window
);

  localparam LEN_W = 6;

  input wire [2*LEN_W-1:0] enq_len_s2;
  input wire [PART_W-1:0] enq_len_pair_s2;
  input wire [1:0] enq_live_s2;
  input wire [1:0] enq_lossless_s2;
  input wire [2*ROOM_W-1:0] enq_room_gr_s2;
  input wire [2*ROOM_W-1:0] enq_room_gs_s2;
  input wire [2*ROOM_W-1:0] enq_room_gh_s2;
  input wire [2*ROOM_W-1:0] enq_room_qr_s2;
  input wire [2*ROOM_W-1:0] enq_room_qs_s2;
  input wire [ROOM_W-1:0] pool_room_us_s2;
  input wire [ROOM_W-1:0] pool_room_uh_s2;
  input wire enq_same_grp_s2;
  output reg in_window;

  // rooms within the S1 saturation window
  function automatic saturated;
    input [ROOM_W-1:0] room;
    begin
      saturated = $signed(room) >= -128 && $signed(room) <= 256;
    end
  endfunction

  always @(*) begin
    in_window = enq_live_s2 == 2'b00 || (saturated(pool_room_us_s2) && saturated(pool_room_uh_s2));
    in_window = in_window && (enq_live_s2 != 2'b11 || (enq_len_pair_s2 ==
        {1'b0, enq_len_s2[0+:LEN_W]} + {1'b0, enq_len_s2[LEN_W+:LEN_W]} &&
        (!enq_same_grp_s2 || enq_lossless_s2[0] == enq_lossless_s2[1])));
    for (int lane = 0; lane < 2; lane++) begin
      in_window = in_window && (!enq_live_s2[lane] || (enq_len_s2[LEN_W*lane+:LEN_W] != 0 &&
          saturated(enq_room_gr_s2[ROOM_W*lane+:ROOM_W]) && saturated(
          enq_room_gs_s2[ROOM_W*lane+:ROOM_W]) && saturated(enq_room_gh_s2[ROOM_W*lane+:ROOM_W]) &&
          saturated(enq_room_qr_s2[ROOM_W*lane+:ROOM_W]) &&
          saturated(enq_room_qs_s2[ROOM_W*lane+:ROOM_W])));
    end
  end

endmodule
