// L2 park buffer
`default_nettype none

module bsw_l2_park (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  park_push,
    input  wire [BSW_MISS_W-1:0] park_push_msg,
    input  wire                  park_push_counted,
    input  wire                  park_push_ahead,
    input  wire                  park_pop,
    input  wire [ BSW_SEQ_W-1:0] park_finished_seq,
    output wire [           2:0] park_count,
    output wire [BSW_MISS_W-1:0] park_head_msg,
    output wire                  park_head_counted,
    output wire                  park_head_ahead,
    output wire                  park_head_early,
    output wire                  park_aged
);

  `include "bsw_defs.vh"
  `include "bsw_l2.vh"

  localparam PARK_IDX_W = 2;

  // Parked misses
  reg [BSW_MISS_W-1:0] park_msg[0:BSW_L2_PARK_DEPTH-1];
  reg [BSW_L2_PARK_DEPTH-1:0] park_counted;
  reg [BSW_L2_PARK_DEPTH-1:0] park_ahead;
  reg [PARK_IDX_W-1:0] park_head;
  reg [PARK_IDX_W-1:0] park_tail;
  reg [PARK_IDX_W:0] park_fill;

  assign park_count = park_fill;
  assign park_head_msg = park_msg[park_head];
  assign park_head_counted = park_counted[park_head];
  assign park_head_ahead = park_ahead[park_head];

  wire [BSW_SEQ_W-1:0] park_head_lead = park_head_msg[BSW_MISS_SEQ_LSB+:BSW_SEQ_W] -
                                        park_finished_seq;
  assign park_head_early = (park_head_lead != 0) && !park_head_lead[BSW_SEQ_W-1];

  // Report a parked miss whose stamp has fallen BSW_AGE_LIMIT fences behind the finished count
  reg [BSW_L2_PARK_DEPTH-1:0] park_entry_aged;
  always @(*) begin : age_check
    integer i;
    reg [PARK_IDX_W-1:0] place;
    reg [BSW_SEQ_W-1:0] lag;
    for (i = 0; i < BSW_L2_PARK_DEPTH; i = i + 1) begin
      place = i[PARK_IDX_W-1:0] - park_head;
      lag = park_finished_seq - park_msg[i][BSW_MISS_SEQ_LSB+:BSW_SEQ_W];
      park_entry_aged[i] = ({1'b0, place} < park_fill) && !lag[BSW_SEQ_W-1] &&
          (lag >= BSW_AGE_LIMIT);
    end
  end

  assign park_aged = |park_entry_aged;

  // Park buffer
  always @(posedge clk or negedge rst_n) begin : park_state
    if (!rst_n) begin
      park_head <= {PARK_IDX_W{1'b0}};
      park_tail <= {PARK_IDX_W{1'b0}};
      park_fill <= {(PARK_IDX_W + 1) {1'b0}};
      park_counted <= {BSW_L2_PARK_DEPTH{1'b0}};
      park_ahead <= {BSW_L2_PARK_DEPTH{1'b0}};
    end else begin
      if (park_push) begin
        park_counted[park_tail] <= park_push_counted;
        park_ahead[park_tail] <= park_push_ahead;
        park_tail <= park_tail + 1'b1;
      end
      if (park_pop) park_head <= park_head + 1'b1;
      if (park_push && !park_pop) park_fill <= park_fill + 1'b1;
      else if (!park_push && park_pop) park_fill <= park_fill - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (park_push) park_msg[park_tail] <= park_push_msg;
  end

endmodule

`default_nettype wire
