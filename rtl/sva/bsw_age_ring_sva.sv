// Stamp age checker for a ring buffer
`default_nettype none

module bsw_age_ring_sva #(
    parameter NUM = 4,
    parameter string PLACE = "ring entry",
    parameter MSG_W = BSW_SEQ_W,
    parameter SEQ_LSB = 0,
    parameter PTR_W = 2,
    parameter FILL_W = 3,
    parameter BEHIND_LIMIT = BSW_AGE_WINDOW,
    parameter AHEAD_LIMIT = BSW_AGE_AHEAD
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [BSW_SEQ_W-1:0] age_count,
    input logic [    PTR_W-1:0] ring_head,
    input logic [   FILL_W-1:0] ring_fill,
    input logic [    MSG_W-1:0] ring_msg [0:NUM-1]
);

  `include "bsw_defs.vh"

  logic [      NUM-1:0] ring_valid;
  logic [NUM*MSG_W-1:0] ring_flat;

  // Mark the entries from the head up to the fill count
  always_comb begin
    for (int i = 0; i < NUM; i++) begin
      int place;
      place = (i >= int'(ring_head)) ? i - int'(ring_head) : i + NUM - int'(ring_head);
      ring_valid[i] = place < int'(ring_fill);
      ring_flat[i*MSG_W+:MSG_W] = ring_msg[i];
    end
  end

  bsw_age_sva #(
      .NUM         (NUM),
      .PLACE       (PLACE),
      .MSG_W       (MSG_W),
      .SEQ_LSB     (SEQ_LSB),
      .BEHIND_LIMIT(BEHIND_LIMIT),
      .AHEAD_LIMIT (AHEAD_LIMIT)
  ) u_age (
      .clk      (clk),
      .rst_n    (rst_n),
      .age_count(age_count),
      .age_valid(ring_valid),
      .age_msg  (ring_flat)
  );

endmodule

`default_nettype wire
