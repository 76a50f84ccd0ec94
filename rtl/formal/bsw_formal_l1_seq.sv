// L1 fence-number placement check
`default_nettype none

module bsw_formal_l1_seq (
    input wire [BSW_SEQ_W-1:0] count,
    input wire [BSW_SEQ_W-1:0] number
);

  `include "bsw_defs.vh"
  `include "bsw_l1.vh"

  localparam [BSW_SEQ_W-1:0] LEAD_MAX = BSW_SEQ_W'(1 << BSW_L1_SEQ_LOW_W);

  integer n;

  // Place the number as the L1 does
  wire [BSW_L1_SEQ_HIGH_W-1:0] count_high = count[BSW_SEQ_W-1:BSW_L1_SEQ_LOW_W];
  wire beyond;
  wire exact;
  wire [BSW_L1_SEQ_LOW_W-1:0] low;

  bsw_l1_seq_place u_place (
      .place_count (count),
      .place_prev  (count_high - 1'b1),
      .place_next  (count_high + 1'b1),
      .place_number(number),
      .place_beyond(beyond),
      .place_exact (exact),
      .place_low   (low)
  );

  // Subtract the whole numbers as a reference
  wire [BSW_SEQ_W-1:0] behind = count - number;
  wire [BSW_SEQ_W-1:0] lead = number - count;
  wire older = (behind != {BSW_SEQ_W{1'b0}}) && !behind[BSW_SEQ_W-1];
  wire ahead = (lead != {BSW_SEQ_W{1'b0}}) && !lead[BSW_SEQ_W-1];

  // Compare every decision of the fill judgement
  // The split must agree from 2**BSW_L1_SEQ_LOW_W fences ahead to half the number range behind,
  // which holds the window of every fill at an L1.
  wire in_range = !behind[BSW_SEQ_W-1] || (lead <= LEAD_MAX);

  always @(*) begin
    if (in_range) begin
      assert ((!beyond && !exact) == ahead);
      assert ((beyond || (exact && (low != {BSW_L1_SEQ_LOW_W{1'b0}}))) == older);
      for (n = 0; n <= BSW_FENCE_HIST; n = n + 1) begin
        assert ((beyond || (exact && (low > n))) == (older && (behind > n)));
      end
    end
  end

endmodule

`default_nettype wire
