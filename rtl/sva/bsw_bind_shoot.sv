// Shootdown checker binding
bind bsw_shoot bsw_shoot_sva #(
    .NUM_HARTS (NUM_HARTS),
    .NUM_SLICES(NUM_SLICES)
) u_shoot_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .fence_valid (fence_valid),
    .fence_ready (fence_ready),
    .fence_type  (fence_type),
    .fence_rs1   (fence_rs1),
    .fence_rs2   (fence_rs2),
    .fence_rs1_x0(fence_rs1_x0),
    .fence_rs2_x0(fence_rs2_x0),
    .fence_virt  (fence_virt),
    .fence_vmid  (fence_vmid),
    .fence_done  (fence_done),
    .bcast_en    (bcast_en),
    .starve      (starve),
    .fb_valid    (fb_valid),
    .fb_msg      (fb_msg),
    .l1_ack      (l1_ack),
    .slice_ack   (slice_ack),
    .lat_valid   (lat_valid),
    .lat_cycles  (lat_cycles),
    .ac_hold     (ac_hold),
    .ac_issued   (ac_issued),
    .ac_waiting  (ac_waiting),
    .miss_aged   (miss_aged),
    .l1_aged     (l1_aged),
    .slice_aged  (slice_aged),
    .aged_hold   (aged_hold)
);
