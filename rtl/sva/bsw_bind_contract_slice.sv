// Network and slice contract binding
`default_nettype none

module bsw_bind_contract_slice #(
    parameter NUM_L1 = 16,
    parameter NUM_SLICES = 4
) (
    input wire                             clk,
    input wire                             rst_n,
    input wire [           NUM_SLICES-1:0] miss_valid,
    input wire [           NUM_SLICES-1:0] miss_ready,
    input wire [NUM_SLICES*BSW_MISS_W-1:0] miss_msg,
    input wire [           NUM_SLICES-1:0] fill_valid,
    input wire [           NUM_SLICES-1:0] fill_ready,
    input wire [NUM_SLICES*BSW_FILL_W-1:0] fill_msg,
    input wire                             fence_valid,
    input wire [           BSW_FMSG_W-1:0] fence_msg
);

  `include "bsw_defs.vh"

  localparam NUM_IDS = NUM_L1 << BSW_SLOT_W;

  genvar g;

  // Check every slice boundary with both sides asserted
  generate
    for (g = 0; g < NUM_SLICES; g = g + 1) begin : g_slice
      wire [          NUM_IDS-1:0] miss_open;
      wire [NUM_IDS*BSW_SEQ_W-1:0] miss_stamp;
      wire [        BSW_SEQ_W-1:0] fence_seq;

      bsw_contract_slice #(
          .NUM_L1      (NUM_L1),
          .NUM_SLICES  (NUM_SLICES),
          .SLICE_INDEX (g),
          .NET_ASSERT  (1),
          .SLICE_ASSERT(1)
      ) u_contract (
          .clk        (clk),
          .rst_n      (rst_n),
          .miss_valid (miss_valid[g]),
          .miss_ready (miss_ready[g]),
          .miss_msg   (miss_msg[g*BSW_MISS_W+:BSW_MISS_W]),
          .fill_valid (fill_valid[g]),
          .fill_ready (fill_ready[g]),
          .fill_msg   (fill_msg[g*BSW_FILL_W+:BSW_FILL_W]),
          .fence_valid(fence_valid),
          .fence_msg  (fence_msg),
          .miss_open  (miss_open),
          .miss_stamp (miss_stamp),
          .fence_seq  (fence_seq)
      );
    end
  endgenerate

endmodule

bind bsw_top bsw_bind_contract_slice #(
    .NUM_L1    (NUM_L1),
    .NUM_SLICES(NUM_SLICES)
) u_bind_contract_slice (
    .clk        (clk),
    .rst_n      (rst_n),
    .miss_valid (top_sl_miss_valid),
    .miss_ready (top_sl_miss_ready),
    .miss_msg   (top_sl_miss_msg),
    .fill_valid (top_sl_fill_valid),
    .fill_ready (top_sl_fill_ready),
    .fill_msg   (top_sl_fill_msg),
    .fence_valid(top_fb_valid),
    .fence_msg  (top_fb_msg)
);

`default_nettype wire
