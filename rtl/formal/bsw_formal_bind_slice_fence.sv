// Slice fence formal check binding
`default_nettype none

bind bsw_slice bsw_formal_slice_fence u_formal_slice_fence (
    .clk          (clk),
    .rst_n        (rst_n),
    .miss_valid   (miss_valid),
    .miss_ready   (miss_ready),
    .miss_msg     (miss_msg),
    .fill_valid   (fill_valid),
    .fill_ready   (fill_ready),
    .fill_msg     (fill_msg),
    .fence_valid  (fence_valid),
    .fence_msg    (fence_msg),
    .fence_ack    (fence_ack),
    .aged         (aged),
    .fence_started(u_l2.u_fence.fence_started)
);

`default_nettype wire
