// Network formal check binding
`default_nettype none

// The buffers and fill arbiters are generate blocks, so this binding names them for the formal
// size of two L1s and two slices.
bind bsw_net bsw_formal_net #(
    .NUM_L1    (NUM_L1),
    .NUM_SLICES(NUM_SLICES)
) u_formal_net (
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
    .miss_aged     (miss_aged),
    .skid_valid    (net_skid_valid_q),
    .skid_msg      (net_skid_msg_q),
    .buf_valid     ({g_req[1].net_buf_valid_q, g_req[0].net_buf_valid_q}),
    .buf_head      ({g_req[1].net_buf_head_q, g_req[0].net_buf_head_q}),
    .buf_tail      ({g_req[1].net_buf_tail_q, g_req[0].net_buf_tail_q}),
    .fill_buf_valid({g_fill_buf[1].net_fill_buf_valid_q, g_fill_buf[0].net_fill_buf_valid_q}),
    .fill_buf_wr   ({g_fill_buf[1].net_fill_buf_wr_q, g_fill_buf[0].net_fill_buf_wr_q}),
    .fill_buf_rd   ({g_fill_buf[1].net_fill_buf_rd_q, g_fill_buf[0].net_fill_buf_rd_q}),
    .fill_buf_msg0 ({g_fill_buf[1].net_fill_buf_msg0_q, g_fill_buf[0].net_fill_buf_msg0_q}),
    .fill_buf_msg1 ({g_fill_buf[1].net_fill_buf_msg1_q, g_fill_buf[0].net_fill_buf_msg1_q}),
    .fill_pop      (net_fill_taken_s0),
    .fill_mask     ({g_fill[1].u_arb.arb_mask, g_fill[0].u_arb.arb_mask})
);

`default_nettype wire
