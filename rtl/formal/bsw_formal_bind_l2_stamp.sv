// L2 answer stamp formal check binding
`default_nettype none

bind bsw_l2 bsw_formal_l2_stamp u_formal_l2_stamp (
    .clk            (clk),
    .rst_n          (rst_n),
    .sf_start_valid (sf_start_valid),
    .sf_finish_valid(sf_finish_valid),
    .sf_seq         (sf_seq),
    .fence_started  (fence_started_seq),
    .fence_state    (u_fence.fence_state),
    .rsp_push       (rsp_kind != RSP_NONE),
    .rsp_push_msg   (rsp_msg),
    .p3_miss        (p3_miss),
    .p2_valid       (p2_valid),
    .p3_valid       (p3_valid),
    .p2_stamp       (p2_stamp),
    .p3_stamp       (p3_stamp),
    .p3_started     (p3_started)
);

`default_nettype wire
