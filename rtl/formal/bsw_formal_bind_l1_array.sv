// L1 entry array formal check binding
`default_nettype none

bind bsw_l1_array bsw_formal_l1_array #(
    .ENTRIES(ENTRIES)
) u_formal_l1_array (
    .clk           (clk),
    .rst_n         (rst_n),
    .cmp_issue     (cmp_issue),
    .cmp_op        (cmp_op),
    .cmp_fill_ign  (cmp_fill_ign),
    .wr_en         (wr_en),
    .wr_ign        (wr_ign),
    .wr_vs_ign     (wr_vs_ign),
    .ctx_satp_mode (ctx_satp_mode),
    .ctx_satp_asid (ctx_satp_asid),
    .ctx_vsatp_mode(ctx_vsatp_mode),
    .ctx_vsatp_asid(ctx_vsatp_asid),
    .ctx_hgatp_mode(ctx_hgatp_mode),
    .ctx_hgatp_vmid(ctx_hgatp_vmid),
    .s1_virt       (s1_virt),
    .cmp_vpn       (cmp_vpn),
    .op_s1         (l1_op_s1),
    .match_s1      (l1_match_s1),
    .victim_s1     (l1_victim_s1),
    .install_s1    (l1_install_s1),
    .ent_valid     (ent_valid),
    .ent_vpn       (ent_vpn),
    .ent_ign       (ent_ign),
    .ent_virt      (ent_virt),
    .ent_vmid      (ent_vmid),
    .ent_asid      (ent_asid),
    .ent_g         (ent_g),
    .ent_s1_mode   (ent_s1_mode),
    .ent_s2_mode   (ent_s2_mode)
);

`default_nettype wire
