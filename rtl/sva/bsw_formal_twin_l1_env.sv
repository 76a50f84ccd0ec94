// L1 environment twin checks
`default_nettype none

module bsw_formal_twin_l1_env #(
    parameter L1_INDEX = 0
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  miss_valid,
    input wire                  miss_ready,
    input wire [BSW_MISS_W-1:0] miss_msg,
    input wire                  fill_valid,
    input wire [BSW_FILL_W-1:0] fill_msg,
    input wire                  fence_valid,
    input wire [BSW_FMSG_W-1:0] fence_msg,
    input wire                  fence_ack
);

  `include "bsw_defs.vh"

  localparam NSLOT = 1 << BSW_SLOT_W;

  // Track misses, fills and fences
  logic [NSLOT-1:0] slot_open;
  logic [BSW_SEQ_W-1:0] slot_seq[NSLOT];
  logic [BSW_SEQ_W-1:0] fence_seq;
  int fence_open;

  wire [BSW_SLOT_W-1:0] miss_slot = miss_msg[BSW_MISS_ID_LSB+:BSW_SLOT_W];
  wire [BSW_SLOT_W-1:0] fill_slot = fill_msg[BSW_FILL_ID_LSB+:BSW_SLOT_W];
  wire [BSW_SEQ_W-1:0] fill_lead = fill_msg[BSW_FILL_SEQ_LSB+:BSW_SEQ_W] - slot_seq[fill_slot];
  wire [BSW_SEQ_W-1:0] fence_lead = fence_seq - slot_seq[fill_slot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_open  <= '0;
      fence_seq  <= '0;
      fence_open <= 0;
      for (int s = 0; s < NSLOT; s++) slot_seq[s] <= '0;
    end else begin
      if (fence_valid) fence_seq <= fence_msg[BSW_FMSG_SEQ_LSB+:BSW_SEQ_W];
      fence_open <= fence_open + int'(fence_valid) - int'(fence_ack);
      if (miss_valid && miss_ready) begin
        slot_open[miss_slot] <= 1'b1;
        slot_seq[miss_slot]  <= miss_msg[BSW_MISS_SEQ_LSB+:BSW_SEQ_W];
      end
      if (fill_valid) slot_open[fill_slot] <= 1'b0;
    end
  end

  a_env_fill_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_valid |-> slot_open[fill_slot] &&
      (fill_msg[BSW_FILL_ID_LSB+BSW_SLOT_W+:BSW_L1_IDX_W] == L1_INDEX[BSW_L1_IDX_W-1:0]))
  else $error("bsw_l1: fill for slot %0d, which has no miss open", fill_slot);
  a_env_fill_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_valid |-> ({1'b0, fill_lead} <= {1'b0, fence_lead} + 9'd4) && (fence_lead < 8'd124))
  else $error("bsw_l1: fill count outside the window of its miss");
  a_env_fence_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
      fence_valid |-> (fence_msg[BSW_FMSG_SEQ_LSB+:BSW_SEQ_W] == fence_seq + 1'b1) &&
      (fence_open < 4))
  else $error("bsw_l1: fence out of sequence or a fifth fence unacknowledged");

endmodule

`default_nettype wire
