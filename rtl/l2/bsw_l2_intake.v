// L2 miss intake
`default_nettype none

module bsw_l2_intake (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  miss_valid,
    output wire                  miss_ready,
    input  wire [BSW_MISS_W-1:0] miss_msg,
    input  wire                  intake_take,
    input  wire [ BSW_SEQ_W-1:0] intake_finished_seq,
    output wire                  intake_valid,
    output wire [BSW_MISS_W-1:0] intake_msg,
    output wire                  intake_aged
);

  `include "bsw_defs.vh"
  `include "bsw_l2.vh"

  localparam INTAKE_IDX_W = 1;

  // Waiting misses
  reg [BSW_MISS_W-1:0] intake_buf[0:BSW_L2_INTAKE_DEPTH-1];
  reg [INTAKE_IDX_W-1:0] intake_head;
  reg [INTAKE_IDX_W-1:0] intake_tail;
  reg [INTAKE_IDX_W:0] intake_fill;
  reg intake_ready_q;

  // Offer the oldest miss, or the arriving one when none waits
  wire intake_empty = (intake_fill == {(INTAKE_IDX_W + 1) {1'b0}});
  wire intake_arrive = miss_valid && intake_ready_q;
  wire intake_push = intake_arrive && !(intake_empty && intake_take);
  wire intake_pop = intake_take && !intake_empty;

  assign miss_ready   = intake_ready_q;
  assign intake_valid = !intake_empty || intake_arrive;
  assign intake_msg   = intake_empty ? miss_msg : intake_buf[intake_head];

  // Report a waiting miss whose stamp has fallen BSW_AGE_LIMIT fences behind the finished count
  reg [BSW_L2_INTAKE_DEPTH-1:0] intake_entry_aged;
  always @(*) begin : age_check
    integer i;
    reg [INTAKE_IDX_W-1:0] place;
    reg [BSW_SEQ_W-1:0] lag;
    for (i = 0; i < BSW_L2_INTAKE_DEPTH; i = i + 1) begin
      place = i[INTAKE_IDX_W-1:0] - intake_head;
      lag = intake_finished_seq - intake_buf[i][BSW_MISS_SEQ_LSB+:BSW_SEQ_W];
      intake_entry_aged[i] = ({1'b0, place} < intake_fill) && !lag[BSW_SEQ_W-1] &&
          (lag >= BSW_AGE_LIMIT);
    end
  end

  assign intake_aged = |intake_entry_aged;

  // Count the misses held after this cycle
  reg [INTAKE_IDX_W:0] intake_fill_next;
  always @(*) begin
    intake_fill_next = intake_fill;
    if (intake_push && !intake_pop) intake_fill_next = intake_fill + 1'b1;
    else if (!intake_push && intake_pop) intake_fill_next = intake_fill - 1'b1;
  end

  // Buffer pointers and the registered ready
  // Ready is low in reset and in the first cycle after it, because the flop takes its first
  // computed value at the first edge after reset.
  always @(posedge clk or negedge rst_n) begin : intake_state
    if (!rst_n) begin
      intake_head <= {INTAKE_IDX_W{1'b0}};
      intake_tail <= {INTAKE_IDX_W{1'b0}};
      intake_fill <= {(INTAKE_IDX_W + 1) {1'b0}};
      intake_ready_q <= 1'b0;
    end else begin
      if (intake_push) intake_tail <= intake_tail + 1'b1;
      if (intake_pop) intake_head <= intake_head + 1'b1;
      intake_fill <= intake_fill_next;
      intake_ready_q <= (intake_fill_next != BSW_L2_INTAKE_DEPTH[INTAKE_IDX_W:0]);
    end
  end

  always @(posedge clk) begin
    if (intake_push) intake_buf[intake_tail] <= miss_msg;
  end

endmodule

`default_nettype wire
