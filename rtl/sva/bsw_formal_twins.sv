// Formal twin check bindings
`default_nettype none

bind bsw_l1_array bsw_formal_twin_l1_array #(
    .ENTRIES(ENTRIES)
) u_twin_l1_array (
    .clk         (clk),
    .rst_n       (rst_n),
    .cmp_issue   (cmp_issue),
    .cmp_op      (cmp_op),
    .cmp_fill_ign(cmp_fill_ign),
    .wr_en       (wr_en),
    .wr_ign      (wr_ign),
    .wr_vs_ign   (wr_vs_ign),
    .op_s1       (l1_op_s1),
    .match_s1    (l1_match_s1),
    .victim_s1   (l1_victim_s1),
    .install_s1  (l1_install_s1),
    .ent_valid   (ent_valid),
    .ent_vpn     (ent_vpn),
    .ent_ign     (ent_ign),
    .ent_virt    (ent_virt),
    .ent_vmid    (ent_vmid),
    .ent_asid    (ent_asid),
    .ent_g       (ent_g),
    .ent_s1_mode (ent_s1_mode),
    .ent_s2_mode (ent_s2_mode)
);

bind bsw_l1 bsw_formal_twin_l1_answer u_twin_l1_answer (
    .clk        (clk),
    .rst_n      (rst_n),
    .fill_valid (fill_valid),
    .fill_msg   (fill_msg),
    .fence_valid(fence_valid),
    .fq_count   (u_fence.fq_count),
    .rsp_valid  (rsp_valid),
    .rsp_ready  (rsp_ready),
    .rsp_id     (rsp_id),
    .fo_take    (fo_take),
    .fo_slot    (fo_slot),
    .sl_busy    (u_slots.sl_busy),
    .sl_resend  (u_slots.sl_resend),
    .sl_req     (u_slots.sl_req),
    .miss_valid (miss_valid),
    .miss_ready (miss_ready),
    .miss_msg   (miss_msg)
);

bind bsw_l2_cam bsw_formal_twin_l2_cam #(
    .L2_CAM(L2_CAM)
) u_twin_l2_cam (
    .clk          (clk),
    .rst_n        (rst_n),
    .cam_valid_p1 (cam_valid_p1),
    .cam_op_p1    (cam_op_p1),
    .cam_commit_p3(cam_commit_p3),
    .cam_valid    (cam_valid),
    .cam_tag      (cam_tag),
    .cam_data     (cam_data)
);

bind bsw_l2_sa bsw_formal_twin_l2_sa #(
    .L2_ROWS(L2_ROWS),
    .L2_WAYS(L2_WAYS)
) u_twin_l2_sa (
    .clk           (clk),
    .rst_n         (rst_n),
    .ent_valid     (ent_valid),
    .ram_write     (ram_write),
    .write_bank    (p3_bank),
    .write_row     (p3_row),
    .sa_read_p1    (sa_read_p1),
    .sa_vpn_p1     (sa_vpn_p1),
    .sa_valid_p2   (sa_valid_p2),
    .sa_op_p2      (sa_op_p2),
    .sa_vpn_p2     (sa_vpn_p2),
    .sa_key_p2     (sa_key_p2),
    .ram_rdata_0   (ram_rdata[0]),
    .ram_rdata_1   (ram_rdata[1]),
    .ent_virt      (ent_virt),
    .ent_g         (ent_g),
    .ent_ahash     (ent_ahash),
    .ent_vhash     (ent_vhash),
    .ent_small     (ent_small),
    .ent_thash     (ent_thash),
    .p3_write      (p3_write),
    .p3_range      (p3_range),
    .p3_row_4k     (p3_row_4k),
    .p3_row_napot  (p3_row_napot),
    .p3_bank_4k    (p3_bank_4k),
    .p3_victim     (p3_victim),
    .p3_clear_4k   (p3_clear_4k),
    .p3_clear_napot(p3_clear_napot),
    .p3_row_data   (p3_row_data),
    .p3_new_virt   (p3_new_virt),
    .p3_new_g      (p3_new_g),
    .p3_new_ahash  (p3_new_ahash),
    .p3_new_vhash  (p3_new_vhash),
    .p3_new_small  (p3_new_small),
    .p3_new_thash  (p3_new_thash)
);

bind bsw_l2 bsw_formal_twin_l2_pipe #(
    .L2_ROWS(L2_ROWS)
) u_twin_l2_pipe (
    .clk     (clk),
    .rst_n   (rst_n),
    .p1_valid(p1_valid),
    .p1_op   (p1_op),
    .p1_vpn  (p1_vpn),
    .p1_key  (p1_key),
    .p2_valid(p2_valid),
    .p2_op   (p2_op),
    .p2_vpn  (p2_vpn)
);

bind bsw_pwc_node bsw_formal_twin_pwc_node #(
    .PWC_ENTRIES(PWC_ENTRIES)
) u_twin_pwc_node (
    .clk        (clk),
    .rst_n      (rst_n),
    .pwc_valid  (pwc_valid),
    .pwc_global (pwc_global),
    .pwc_virt   (pwc_virt),
    .pwc_vpn    (pwc_vpn),
    .pwc_vmid   (pwc_vmid),
    .pwc_asid   (pwc_asid),
    .pwc_s1_mode(pwc_s1_mode),
    .pwc_s2_mode(pwc_s2_mode),
    .pwc_space  (pwc_space),
    .pwc_level  (pwc_level)
);

bind bsw_pwc_leaf bsw_formal_twin_pwc_leaf #(
    .PWC_ENTRIES(PWC_ENTRIES)
) u_twin_pwc_leaf (
    .clk       (clk),
    .rst_n     (rst_n),
    .leaf_valid(leaf_valid),
    .leaf_page (leaf_page),
    .leaf_size (leaf_size),
    .leaf_vmid (leaf_vmid),
    .leaf_mode (leaf_mode),
    .leaf_space(leaf_space)
);

bind bsw_l1 bsw_formal_twin_l1_fill #(
    .HART_INDEX(HART_INDEX)
) u_twin_l1_fill (
    .clk       (clk),
    .rst_n     (rst_n),
    .fill_valid(fill_valid),
    .fill_msg  (fill_msg),
    .fq_take   (fq_take),
    .fq_msg    (fq_msg),
    .fc_count  (fc_count),
    .fo_take   (fo_take),
    .fo_slot   (fo_slot),
    .fo_msg    (fo_msg),
    .fo_req    (fo_req),
    .fo_ctx    (fo_ctx),
    .rs_answer (u_slots.rs_answer),
    .fo_req_seq(u_slots.sl_seq[fo_slot]),
    .wr_en     (fo_take && fo_install),
    .kind_s1   (l1_kind_s1)
);

`default_nettype wire
