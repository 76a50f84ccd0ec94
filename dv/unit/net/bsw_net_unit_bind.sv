// Network testbench contract binding
`default_nettype none

// Bind the L1, slice and count contracts with both sides asserted. The testbench stands in for
// every L1, every slice and the shootdown unit, so their sides check the stimulus and the network
// sides check the network. The monitor outputs serve the formal checkers only.
module bsw_net_unit_bind #(
    parameter NUM_L1 = 16,
    parameter NUM_SLICES = 4
) (
    input wire                             clk,
    input wire                             rst_n,
    input wire [               NUM_L1-1:0] l1_miss_valid,
    input wire [               NUM_L1-1:0] l1_miss_ready,
    input wire [    NUM_L1*BSW_MISS_W-1:0] l1_miss_msg,
    input wire [           NUM_SLICES-1:0] sl_miss_valid,
    input wire [           NUM_SLICES-1:0] sl_miss_ready,
    input wire [NUM_SLICES*BSW_MISS_W-1:0] sl_miss_msg,
    input wire [           NUM_SLICES-1:0] sl_fill_valid,
    input wire [           NUM_SLICES-1:0] sl_fill_ready,
    input wire [NUM_SLICES*BSW_FILL_W-1:0] sl_fill_msg,
    input wire [               NUM_L1-1:0] l1_fill_valid,
    input wire [    NUM_L1*BSW_FILL_W-1:0] l1_fill_msg,
    input wire                             fence_valid,
    input wire [           BSW_FMSG_W-1:0] fence_msg,
    input wire [            BSW_SEQ_W-1:0] fence_next_seq,
    input wire                             miss_aged
);

  `include "bsw_defs.vh"
  `include "bsw_l1.vh"

  localparam NUM_IDS = NUM_L1 << BSW_SLOT_W;

  genvar g;

  /* verilator lint_off PINCONNECTEMPTY */

  // One L1 contract per miss and fill channel
  generate
    for (g = 0; g < NUM_L1; g = g + 1) begin : g_l1
      bsw_contract_l1 #(
          .L1_ASSERT (1),
          .NET_ASSERT(1),
          .L1_INDEX  (g),
          .NUM_SLICES(NUM_SLICES)
      ) u_contract (
          .clk          (clk),
          .rst_n        (rst_n),
          .miss_valid   (l1_miss_valid[g]),
          .miss_ready   (l1_miss_ready[g]),
          .miss_msg     (l1_miss_msg[g*BSW_MISS_W+:BSW_MISS_W]),
          .fill_valid   (l1_fill_valid[g]),
          .fill_msg     (l1_fill_msg[g*BSW_FILL_W+:BSW_FILL_W]),
          .fence_valid  (fence_valid),
          .fence_msg    (fence_msg),
          .miss_open    (),
          .miss_open_seq(),
          .fence_last   ()
      );
    end
  endgenerate

  // One slice contract per slice channel
  generate
    for (g = 0; g < NUM_SLICES; g = g + 1) begin : g_slice
      bsw_contract_slice #(
          .NUM_L1      (NUM_L1),
          .NUM_SLICES  (NUM_SLICES),
          .SLICE_INDEX (g),
          .NET_ASSERT  (1),
          .SLICE_ASSERT(1)
      ) u_contract (
          .clk        (clk),
          .rst_n      (rst_n),
          .miss_valid (sl_miss_valid[g]),
          .miss_ready (sl_miss_ready[g]),
          .miss_msg   (sl_miss_msg[g*BSW_MISS_W+:BSW_MISS_W]),
          .fill_valid (sl_fill_valid[g]),
          .fill_ready (sl_fill_ready[g]),
          .fill_msg   (sl_fill_msg[g*BSW_FILL_W+:BSW_FILL_W]),
          .fence_valid(fence_valid),
          .fence_msg  (fence_msg),
          .miss_open  (),
          .miss_stamp (),
          .fence_seq  ()
      );
    end
  endgenerate

  // Fence numbers and the aged hold against miss_aged
  bsw_contract_count #(
      .SHOOT_ASSERT(1),
      .NET_ASSERT  (1)
  ) u_contract_count (
      .clk           (clk),
      .rst_n         (rst_n),
      .fence_valid   (fence_valid),
      .fence_msg     (fence_msg),
      .fence_next_seq(fence_next_seq),
      .miss_aged     (miss_aged),
      .fence_last    ()
  );

  /* verilator lint_on PINCONNECTEMPTY */

endmodule

bind bsw_net_unit_tb bsw_net_unit_bind #(
    .NUM_L1    (NUM_L1),
    .NUM_SLICES(NUM_SLICES)
) u_contracts (
    .clk           (dut_clk),
    .rst_n         (rst_n),
    .l1_miss_valid (l1_miss_valid),
    .l1_miss_ready (l1_miss_ready),
    .l1_miss_msg   (l1_miss_msg),
    .sl_miss_valid (sl_miss_valid),
    .sl_miss_ready (sl_miss_ready),
    .sl_miss_msg   (sl_miss_msg),
    .sl_fill_valid (sl_fill_valid),
    .sl_fill_ready (sl_fill_ready),
    .sl_fill_msg   (sl_fill_msg),
    .l1_fill_valid (l1_fill_valid),
    .l1_fill_msg   (l1_fill_msg),
    .fence_valid   (fence_valid),
    .fence_msg     (fence_msg),
    .fence_next_seq(fence_next_seq),
    .miss_aged     (miss_aged)
);

// Stamp age checks of the network's reporting places, as the top-level build binds them
bind bsw_net bsw_age_sva #(
    .NUM    (NUM_L1),
    .PLACE  ("presented miss"),
    .MSG_W  (BSW_MISS_W),
    .SEQ_LSB(BSW_MISS_SEQ_LSB)
) u_age_l1_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .age_count(fence_next_seq - 1'b1),
    .age_valid(l1_miss_valid),
    .age_msg  (l1_miss_msg)
);

bind bsw_net bsw_age_sva #(
    .NUM    (NUM_L1),
    .PLACE  ("skid miss"),
    .MSG_W  (BSW_MISS_W),
    .SEQ_LSB(BSW_MISS_SEQ_LSB)
) u_age_skid_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .age_count(fence_next_seq - 1'b1),
    .age_valid(net_skid_valid_q),
    .age_msg  (net_skid_msg_q)
);

bind bsw_net bsw_age_sva #(
    .NUM    (NUM_SLICES),
    .PLACE  ("slice buffer miss"),
    .MSG_W  (BSW_MISS_W),
    .SEQ_LSB(BSW_MISS_SEQ_LSB)
) u_age_buf_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .age_count(fence_next_seq - 1'b1),
    .age_valid(sl_miss_valid),
    .age_msg  (sl_miss_msg)
);

bind bsw_net bsw_age_net_sva #(
    .NUM_SLICES(NUM_SLICES)
) u_age_tail_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .age_count(fence_next_seq - 1'b1)
);

`default_nettype wire
