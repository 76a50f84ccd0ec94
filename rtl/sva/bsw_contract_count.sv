// Shootdown to network count contract
`default_nettype none

module bsw_contract_count #(
    parameter SHOOT_ASSERT = 1,
    parameter NET_ASSERT   = 1
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  fence_valid,
    input  wire [BSW_FMSG_W-1:0] fence_msg,
    input  wire [ BSW_SEQ_W-1:0] fence_next_seq,
    input  wire                  miss_aged,
    output wire [ BSW_SEQ_W-1:0] fence_last
);

  `include "bsw_defs.vh"

  wire [BSW_SEQ_W-1:0] fence_seq = fence_msg[BSW_FMSG_SEQ_LSB+:BSW_SEQ_W];

  // Track the last fence broadcast
  reg  [BSW_SEQ_W-1:0] fence_last_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_last_q <= {BSW_SEQ_W{1'b0}};
    end else if (fence_valid) begin
      fence_last_q <= fence_seq;
    end
  end

  assign fence_last = fence_last_q;

  // Delay the aged flag by two cycles
  reg aged_last_q;
  reg aged_before_q;
  reg reset_left_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aged_last_q   <= 1'b0;
      aged_before_q <= 1'b0;
      reset_left_q  <= 1'b0;
    end else begin
      aged_last_q   <= miss_aged;
      aged_before_q <= aged_last_q;
      reset_left_q  <= 1'b1;
    end
  end

  // Name the rules of each side
  wire fence_step = !fence_valid || (fence_seq == fence_last_q + 1'b1);
  wire next_past = (fence_next_seq == (fence_valid ? fence_seq : fence_last_q) + 1'b1);
  wire fence_held = !fence_valid || !aged_before_q;
  wire aged_clear = reset_left_q || !miss_aged;

  // Shootdown side
  generate
    if (SHOOT_ASSERT) begin : g_shoot_assert
      p_fence_step :
      assert property (@(posedge clk) !rst_n || fence_step);
      p_next_seq :
      assert property (@(posedge clk) !rst_n || next_past);
      p_aged_hold :
      assert property (@(posedge clk) !rst_n || fence_held);
    end else begin : g_shoot_assume
      p_fence_step :
      assume property (@(posedge clk) !rst_n || fence_step);
      p_next_seq :
      assume property (@(posedge clk) !rst_n || next_past);
      p_aged_hold :
      assume property (@(posedge clk) !rst_n || fence_held);
    end
  endgenerate

  // Network side
  generate
    if (NET_ASSERT) begin : g_net_assert
      p_aged_reset :
      assert property (@(posedge clk) !rst_n || aged_clear);
    end else begin : g_net_assume
      p_aged_reset :
      assume property (@(posedge clk) !rst_n || aged_clear);
    end
  endgenerate

endmodule

`default_nettype wire
