// Slice fence formal checks
`default_nettype none

module bsw_formal_slice_fence (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  miss_valid,
    input wire                  miss_ready,
    input wire [BSW_MISS_W-1:0] miss_msg,
    input wire                  fill_valid,
    input wire                  fill_ready,
    input wire [BSW_FILL_W-1:0] fill_msg,
    input wire                  fence_valid,
    input wire [BSW_FMSG_W-1:0] fence_msg,
    input wire                  fence_ack,
    input wire                  aged,
    input wire                  ac_hold,
    input wire                  ac_issued,
    input wire                  ac_waiting,
    input wire [ BSW_SEQ_W-1:0] fence_started
);

  `include "bsw_defs.vh"

  // Hold reset in the first cycle
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Fence contract, target side asserted
  wire [BSW_SEQ_W-1:0] sent_seq;
  wire [          2:0] open_count;
  wire [BSW_SEQ_W-1:0] acked_seq;

  bsw_contract_fence #(
      .SHOOT_ASSERT (0),
      .TARGET_ASSERT(1),
      .SLICE        (1)
  ) u_contract_fence (
      .clk        (clk),
      .rst_n      (rst_n),
      .fence_valid(fence_valid),
      .fence_msg  (fence_msg),
      .fence_ack  (fence_ack),
      .aged       (aged),
      .ac_hold    (ac_hold),
      .ac_issued  (ac_issued),
      .ac_waiting (ac_waiting),
      .last_seq   (sent_seq),
      .open_count (open_count),
      .acked_seq  (acked_seq)
  );

  // Network contract, slice side asserted
  localparam NUM_IDS = 2 << BSW_SLOT_W;

  wire [          NUM_IDS-1:0] miss_open;
  wire [NUM_IDS*BSW_SEQ_W-1:0] miss_stamp;
  wire [        BSW_SEQ_W-1:0] net_fence_seq;

  bsw_contract_slice #(
      .NUM_L1      (2),
      .NUM_SLICES  (2),
      .SLICE_INDEX (0),
      .NET_ASSERT  (0),
      .SLICE_ASSERT(1)
  ) u_contract_slice (
      .clk        (clk),
      .rst_n      (rst_n),
      .miss_valid (miss_valid),
      .miss_ready (miss_ready),
      .miss_msg   (miss_msg),
      .fill_valid (fill_valid),
      .fill_ready (fill_ready),
      .fill_msg   (fill_msg),
      .fence_valid(fence_valid),
      .fence_msg  (fence_msg),
      .miss_open  (miss_open),
      .miss_stamp (miss_stamp),
      .fence_seq  (net_fence_seq)
  );

  // Measure each fill against the started count
  // The age of a miss comes from p_miss_age and p_open_age of the network side above.
  wire [BSW_SEQ_W-1:0] fill_seq = fill_msg[BSW_FILL_SEQ_LSB+:BSW_SEQ_W];
  wire [BSW_SEQ_W-1:0] fill_lag = fence_started - fill_seq;

  // Check the window of every fill
  // A fill is never ahead of the started count and is less than BSW_AGE_WINDOW fences behind it.
  always @(*) begin
    if (rst_n && fill_valid) begin
      p_fill_window : assert (fill_lag < BSW_SEQ_W'(BSW_AGE_WINDOW));
    end
  end

endmodule

`default_nettype wire
