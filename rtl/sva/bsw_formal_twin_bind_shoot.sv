// Shootdown port check binding
`default_nettype none

bind bsw_shoot bsw_formal_twin_shoot #(
    .NUM_HARTS     (NUM_HARTS),
    .NUM_SLICES    (NUM_SLICES),
    .CHECK_OPERANDS(1)
) u_twin_shoot (
    .clk           (clk),
    .rst_n         (rst_n),
    .fence_valid   (fence_valid),
    .fence_ready   (fence_ready),
    .fence_done    (fence_done),
    .starve        (starve),
    .fb_valid      (fb_valid),
    .fb_msg        (fb_msg),
    .l1_ack        (l1_ack),
    .slice_ack     (slice_ack),
    .ac_hold       (ac_hold),
    .ac_issued     (ac_issued),
    .ac_waiting    (ac_waiting),
    .fence_next_seq(fence_next_seq),
    .miss_aged     (miss_aged),
    .l1_aged       (l1_aged),
    .slice_aged    (slice_aged),
    .aged_hold     (aged_hold),
    .fence_type    (fence_type),
    .fence_rs1     (fence_rs1),
    .fence_rs2     (fence_rs2),
    .fence_rs1_x0  (fence_rs1_x0),
    .fence_rs2_x0  (fence_rs2_x0),
    .fence_virt    (fence_virt),
    .fence_vmid    (fence_vmid),
    .bcast_en      (bcast_en),
    .queue_count   (shoot_q_count)
);

`default_nettype wire
