// Slice old-lookup judgement formal check binding
`default_nettype none

bind bsw_l2_fence bsw_formal_l2_far u_formal_l2_far (
    .clk           (clk),
    .rst_n         (rst_n),
    .sf_start_valid(sf_start_valid),
    .sf_msg        (sf_msg),
    .fence_started (fence_started),
    .look_virt_p1  (look_virt_p1),
    .look_vmid_p1  (look_vmid_p1),
    .look_asid_p1  (look_asid_p1),
    .look_seq_p2   (look_seq_p2),
    .look_virt_p2  (look_virt_p2),
    .look_vmid_p2  (look_vmid_p2),
    .look_asid_p2  (look_asid_p2),
    .look_far      (look_far),
    .far_hit       (far_hit),
    .far_seq       (far_seq),
    .far_lap       (far_lap)
);

`default_nettype wire
