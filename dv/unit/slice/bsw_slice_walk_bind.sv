// Slice walk testbench contract binding
`default_nettype none

// Bind the network and slice contract with both sides asserted. The testbench stands in for the
// network and the shootdown unit, so the network side checks its misses and fence numbers. Its
// misses go to every home, so the contract is instanced for a cluster of one slice.
bind bsw_slice_walk_tb bsw_contract_slice #(
    .NUM_L1      (16),
    .NUM_SLICES  (1),
    .SLICE_INDEX (0),
    .NET_ASSERT  (1),
    .SLICE_ASSERT(1)
) u_contract_slice (
    .clk        (dut_clk),
    .rst_n      (rst_n),
    .miss_valid (miss_valid),
    .miss_ready (miss_ready),
    .miss_msg   (miss_msg),
    .fill_valid (fill_valid),
    .fill_ready (fill_ready),
    .fill_msg   (fill_msg),
    .fence_valid(fence_valid),
    .fence_msg  (fence_msg),
    // The monitor outputs serve the formal checkers only.
    /* verilator lint_off PINCONNECTEMPTY */
    .miss_open  (),
    .miss_stamp (),
    .fence_seq  ()
    /* verilator lint_on PINCONNECTEMPTY */
);

`default_nettype wire
