// Slice exactly-once formal check binding
`default_nettype none

bind bsw_slice bsw_formal_slice_once #(
    .NUM_L1     (2 * NUM_HARTS),
    .NUM_SLICES (2),
    .SLICE_INDEX(SLICE_INDEX)
) u_formal_slice_once (
    .clk             (clk),
    .rst_n           (rst_n),
    .miss_valid      (miss_valid),
    .miss_ready      (miss_ready),
    .miss_msg        (miss_msg),
    .fill_valid      (fill_valid),
    .fill_ready      (fill_ready),
    .fill_msg        (fill_msg),
    .fence_valid     (fence_valid),
    .fence_msg       (fence_msg),
    .fence_ack       (fence_ack),
    .aged            (aged),
    .ac_hold         (ac_hold),
    .ac_issued       (ac_issued),
    .ac_waiting      (ac_waiting),
    .l2_watch_id     (u_l2.u_formal_slice_l2.watch_id),
    .mshr_watch_id   (u_mshr.u_formal_slice_mshr.watch_id),
    .l2_watch_in_mshr(u_l2.u_formal_slice_l2.watch_in_mshr),
    .mshr_watch_open (u_mshr.u_formal_slice_mshr.watch_open),
    .mshr_walk_open  (u_mshr.u_formal_slice_mshr.walk_open),
    .walk_open       (u_walk.u_formal_slice_walk.walk_open)
);

`default_nettype wire
