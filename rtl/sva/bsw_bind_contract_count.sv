// Count contract binding
`default_nettype none

bind bsw_top bsw_contract_count #(
    .SHOOT_ASSERT(1),
    .NET_ASSERT  (1)
) u_contract_count (
    .clk           (clk),
    .rst_n         (rst_n),
    .fence_valid   (top_fb_valid),
    .fence_msg     (top_fb_msg),
    .fence_next_seq(top_fence_next_seq),
    .miss_aged     (top_miss_aged),
    // The monitor output serves the formal checkers only.
    /* verilator lint_off PINCONNECTEMPTY */
    .fence_last    ()
    /* verilator lint_on PINCONNECTEMPTY */
);

`default_nettype wire
