// Shootdown formal check binding
`default_nettype none

bind bsw_shoot bsw_formal_shoot #(
    .NUM_HARTS (NUM_HARTS),
    .NUM_SLICES(NUM_SLICES)
) u_formal_shoot (
    .clk           (clk),
    .rst_n         (rst_n),
    .fence_valid   (fence_valid),
    .fence_ready   (fence_ready),
    .fence_done    (fence_done),
    .fence_type    (fence_type),
    .fence_rs1     (fence_rs1),
    .fence_rs2     (fence_rs2),
    .fence_rs1_x0  (fence_rs1_x0),
    .fence_rs2_x0  (fence_rs2_x0),
    .fence_virt    (fence_virt),
    .fence_vmid    (fence_vmid),
    .bcast_en      (bcast_en),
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
    .flight        (shoot_flight_q),
    .head          (shoot_head_q),
    .live          (shoot_live_q),
    .hart          (shoot_hart_q),
    .mask          (shoot_mask_q),
    .next          (shoot_next_q),
    .ack_q         (shoot_ack_q),
    .turn_last     (shoot_turn_last_q),
    .owed          (shoot_owed_q),
    .ac_busy       (shoot_ac_busy_q)
);

`default_nettype wire
