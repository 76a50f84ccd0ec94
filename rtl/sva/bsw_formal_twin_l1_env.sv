// L1 environment twin checks
`default_nettype none

module bsw_formal_twin_l1_env (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  fence_valid,
    input wire [BSW_FMSG_W-1:0] fence_msg,
    input wire                  fence_ack,
    input wire                  aged
);

  `include "bsw_defs.vh"

  // Track fences and the aged flag
  logic [BSW_SEQ_W-1:0] fence_seq;
  int fence_open;
  logic aged_prev;
  logic aged_past;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_seq  <= '0;
      fence_open <= 0;
      aged_prev  <= 1'b0;
      aged_past  <= 1'b0;
    end else begin
      if (fence_valid) fence_seq <= fence_msg[BSW_FMSG_SEQ_LSB+:BSW_SEQ_W];
      fence_open <= fence_open + int'(fence_valid) - int'(fence_ack);
      aged_prev  <= aged;
      aged_past  <= aged_prev;
    end
  end

  a_env_fence_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
      fence_valid |-> (fence_msg[BSW_FMSG_SEQ_LSB+:BSW_SEQ_W] == fence_seq + 1'b1) &&
      (fence_open < 4))
  else $error("bsw_l1: fence out of sequence or a fifth fence unacknowledged");
  a_env_fence_aged :
  assert property (@(posedge clk) disable iff (!rst_n) fence_valid |-> !aged_past)
  else $error("bsw_l1: fence arrived two cycles after the L1 reported an aged stamp");

endmodule

`default_nettype wire
