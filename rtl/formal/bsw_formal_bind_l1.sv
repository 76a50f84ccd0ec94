// L1 TLB formal check binding
`default_nettype none

bind bsw_l1 bsw_formal_l1 #(
    .ENTRIES (ENTRIES),
    .L1_INDEX(L1_INDEX)
) u_formal_l1 (
    .clk          (clk),
    .rst_n        (rst_n),
    .req_valid    (req_valid),
    .req_ready    (req_ready),
    .req_id       (req_id),
    .req_va       (req_va),
    .req_priv     (req_priv),
    .req_acc      (req_acc),
    .req_virt     (req_virt),
    .rsp_valid    (rsp_valid),
    .rsp_ready    (rsp_ready),
    .rsp_id       (rsp_id),
    .miss_valid   (miss_valid),
    .miss_ready   (miss_ready),
    .miss_msg     (miss_msg),
    .fill_valid   (fill_valid),
    .fill_msg     (fill_msg),
    .fence_valid  (fence_valid),
    .fence_msg    (fence_msg),
    .fence_ack    (fence_ack),
    .starve       (starve),
    .fq_take      (fq_take),
    .fq_applied   (fq_applied),
    .fq_msg       (fq_msg),
    .aq_done      (u_fence.aq_done),
    .aq_count     (u_fence.aq_count),
    .rsp_push     (rsp_push),
    .rsp_count    (rsp_count),
    .ent_valid    (u_array.ent_valid),
    .ent_write    (u_array.l1_write_s0),
    .ent_vpn      (u_array.ent_vpn),
    .ent_ign      (u_array.ent_ign),
    .ent_vs_ign   (u_array.ent_vs_ign),
    .ent_virt     (u_array.ent_virt),
    .ent_vmid     (u_array.ent_vmid),
    .ent_asid     (u_array.ent_asid),
    .ent_g        (u_array.ent_g),
    .ent_s1_mode  (u_array.ent_s1_mode),
    .ent_s2_mode  (u_array.ent_s2_mode)
);

`default_nettype wire
