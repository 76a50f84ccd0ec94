// Slice fence twin bindings
`default_nettype none

bind bsw_l2_fence bsw_formal_twin_l2_fence u_twin_l2_fence (
    .clk            (clk),
    .rst_n          (rst_n),
    .fence_valid    (fence_valid),
    .fence_ack      (fence_ack),
    .sf_start_valid (sf_start_valid),
    .sf_finish_valid(sf_finish_valid),
    .sf_msg         (sf_msg),
    .sf_seq         (sf_seq),
    .fence_busy     (fence_busy),
    .fence_started  (fence_started),
    .queue_full     (queue_full),
    .look_virt_p1   (look_virt_p1),
    .look_vmid_p1   (look_vmid_p1),
    .look_asid_p1   (look_asid_p1),
    .look_seq_p2    (look_seq_p2),
    .look_retry_p2  (look_retry_p2),
    .far_seq        (far_seq),
    .far_lap        (far_lap)
);

bind bsw_walk bsw_formal_twin_walk_fence #(
    .NUM_WALK(NUM_WALK)
) u_twin_walk_fence (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .walk_req_valid         (walk_req_valid),
    .walk_req_ready         (walk_req_ready),
    .walk_req_msg           (walk_req_msg),
    .walk_rsp_valid         (walk_rsp_valid),
    .walk_rsp_ready         (walk_rsp_ready),
    .walk_rsp_msg           (walk_rsp_msg),
    .sf_start_valid         (sf_start_valid),
    .sf_finish_valid        (sf_finish_valid),
    .sf_msg                 (sf_msg),
    .sf_seq                 (sf_seq),
    .pwc_install_valid      (pwc_install_valid),
    .pwc_gnode_install_valid(pwc_gnode_install_valid),
    .pwc_gleaf_install_valid(pwc_gleaf_install_valid),
    .eng_idle               (eng_idle),
    .eng_rsp_msg            (eng_rsp_msg),
    .eng_install_valid      (eng_install_valid),
    .rsp_load               (rsp_load),
    .rsp_grant              (rsp_grant),
    .disp_onehot            (disp_onehot),
    .mem_req_valid          (mem_req_valid),
    .mem_req_ready          (mem_req_ready)
);

bind bsw_pwc bsw_formal_twin_pwc_fence #(
    .PWC_ENTRIES(PWC_ENTRIES)
) u_twin_pwc_fence (
    .clk           (clk),
    .rst_n         (rst_n),
    .sf_start_valid(sf_start_valid),
    .sf_msg        (sf_msg),
    .vs_valid      (u_vs_node.pwc_valid),
    .vs_global     (u_vs_node.pwc_global),
    .vs_virt       (u_vs_node.pwc_virt),
    .vs_vmid       (u_vs_node.pwc_vmid),
    .vs_asid       (u_vs_node.pwc_asid),
    .vs_write      (u_vs_node.install_onehot),
    .vs_fire       (u_vs_node.install_fire),
    .vs_hit        (u_vs_node.hit_live),
    .gnode_valid   (u_g_node.pwc_valid),
    .gnode_virt    (u_g_node.pwc_virt),
    .gnode_vmid    (u_g_node.pwc_vmid),
    .gnode_write   (u_g_node.install_onehot),
    .gnode_fire    (u_g_node.install_fire),
    .gnode_hit     (u_g_node.hit_live),
    .gleaf_valid   (u_g_leaf.leaf_valid),
    .gleaf_page    (u_g_leaf.leaf_page),
    .gleaf_size    (u_g_leaf.leaf_size),
    .gleaf_vmid    (u_g_leaf.leaf_vmid),
    .gleaf_write   (u_g_leaf.install_onehot),
    .gleaf_fire    (u_g_leaf.install_fire),
    .gleaf_hit     (u_g_leaf.hit_live)
);

bind bsw_l2 bsw_formal_twin_l2_stamp u_twin_l2_stamp (
    .clk          (clk),
    .rst_n        (rst_n),
    .sf_seq       (sf_seq),
    .fence_started(fence_started_seq),
    .rsp_push     (rsp_kind != RSP_NONE),
    .rsp_push_msg (rsp_msg),
    .p3_miss      (p3_miss)
);

bind bsw_mshr bsw_formal_twin_mshr_stamp u_twin_mshr_stamp (
    .clk            (clk),
    .rst_n          (rst_n),
    .walk_rsp_valid (walk_rsp_valid),
    .walk_rsp_ready (walk_rsp_ready),
    .walk_rsp_msg   (walk_rsp_msg),
    .mshr_rsp_valid (mshr_rsp_valid),
    .mshr_rsp_ready (mshr_rsp_ready),
    .mshr_rsp_msg   (mshr_rsp_msg),
    .mshr_fill_valid(mshr_fill_valid),
    .mshr_fill_ready(mshr_fill_ready),
    .mshr_fill_msg  (mshr_fill_msg),
    .sf_seq         (sf_seq)
);

`default_nettype wire
