// Stamp age checker
`default_nettype none

module bsw_age_sva #(
    parameter NUM = 1,
    parameter string PLACE = "stamp",
    // Each entry is a message of MSG_W bits with its stamp at SEQ_LSB
    parameter MSG_W = BSW_SEQ_W,
    parameter SEQ_LSB = 0,
    // A stamp that waits is never this many fences behind the count it meets
    parameter BEHIND_LIMIT = BSW_AGE_WINDOW,
    // nor more than this many ahead of it
    parameter AHEAD_LIMIT = BSW_AGE_AHEAD
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [BSW_SEQ_W-1:0] age_count,
    input logic [      NUM-1:0] age_valid,
    input logic [NUM*MSG_W-1:0] age_msg
);

  `include "bsw_defs.vh"

  // A count moves one fence at a time, so a stamp that wrapped must first cross this window
  function automatic logic in_window(input logic [BSW_SEQ_W-1:0] behind);
    return (int'(behind) < BEHIND_LIMIT) || (int'(behind) >= (1 << BSW_SEQ_W) - AHEAD_LIMIT);
  endfunction

  for (genvar i = 0; i < NUM; i++) begin : g_stamp
    wire [BSW_SEQ_W-1:0] stamp = age_msg[i*MSG_W+SEQ_LSB+:BSW_SEQ_W];
    wire [BSW_SEQ_W-1:0] behind = age_count - stamp;

    a_stamp_age :
    assert property (@(posedge clk) disable iff (!rst_n) age_valid[i] |-> in_window(behind))
    else $error("bsw_age: %s %0d stamped %0d against count %0d", PLACE, i, stamp, age_count);
  end

endmodule

`default_nettype wire
