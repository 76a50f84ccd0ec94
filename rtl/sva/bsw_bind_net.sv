// Network checker binding
bind bsw_net bsw_net_sva #(
    .NUM_L1    (NUM_L1),
    .NUM_SLICES(NUM_SLICES)
) u_net_sva (
    .clk           (clk),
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
    .fence_next_seq(fence_next_seq),
    .fill_pop      (net_fill_taken_s0)
);
