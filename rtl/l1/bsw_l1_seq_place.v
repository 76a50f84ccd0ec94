// L1 fence-number placement
`default_nettype none

module bsw_l1_seq_place (
    input  wire [        BSW_SEQ_W-1:0] place_count,
    input  wire [BSW_L1_SEQ_HIGH_W-1:0] place_prev,
    input  wire [BSW_L1_SEQ_HIGH_W-1:0] place_next,
    input  wire [        BSW_SEQ_W-1:0] place_number,
    output wire                         place_beyond,
    output wire                         place_exact,
    output wire [ BSW_L1_SEQ_LOW_W-1:0] place_low
);

  `include "bsw_defs.vh"
  `include "bsw_l1.vh"

  wire [BSW_L1_SEQ_HIGH_W-1:0] count_high = place_count[BSW_SEQ_W-1:BSW_L1_SEQ_LOW_W];
  wire [BSW_L1_SEQ_HIGH_W-1:0] number_high = place_number[BSW_SEQ_W-1:BSW_L1_SEQ_LOW_W];

  // Match the high parts
  wire same = (number_high == count_high);
  wire prev = (number_high == place_prev);
  wire next = (number_high == place_next);

  // Subtract the low parts
  wire [BSW_L1_SEQ_LOW_W:0] low = {1'b0, place_count[BSW_L1_SEQ_LOW_W-1:0]} -
      {1'b0, place_number[BSW_L1_SEQ_LOW_W-1:0]};
  wire borrow = low[BSW_L1_SEQ_LOW_W];

  // Classify the distance
  // A high part that matches none of the three is taken to be behind, because a number is never
  // more than 2**BSW_L1_SEQ_LOW_W fences ahead of the count it meets.
  assign place_exact = (same && !borrow) || (prev && borrow);
  assign place_beyond = !same && !next && (!prev || !borrow);
  assign place_low = low[BSW_L1_SEQ_LOW_W-1:0];

endmodule

`default_nettype wire
