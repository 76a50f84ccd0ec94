// L1 to network contract binding
`default_nettype none

bind bsw_l1 bsw_contract_l1 #(
    .L1_ASSERT (1),
    .NET_ASSERT(1),
    .L1_INDEX  (L1_INDEX),
    .NUM_SLICES(NUM_SLICES)
) u_contract_l1 (
    .clk          (clk),
    .rst_n        (rst_n),
    .miss_valid   (miss_valid),
    .miss_ready   (miss_ready),
    .miss_msg     (miss_msg),
    .fill_valid   (fill_valid),
    .fill_msg     (fill_msg),
    .fence_valid  (fence_valid),
    .fence_msg    (fence_msg),
    // The monitor outputs serve the formal checkers only.
    /* verilator lint_off PINCONNECTEMPTY */
    .miss_open    (),
    .miss_open_seq(),
    .fence_last   ()
    /* verilator lint_on PINCONNECTEMPTY */
);

`default_nettype wire
