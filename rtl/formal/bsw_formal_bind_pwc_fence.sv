// Walk cache fence formal check binding
`default_nettype none

bind bsw_pwc bsw_formal_pwc_fence #(
    .PWC_ENTRIES(PWC_ENTRIES)
) u_formal_pwc_fence (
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
    .gnode_valid   (u_g_node.pwc_valid),
    .gnode_virt    (u_g_node.pwc_virt),
    .gnode_vmid    (u_g_node.pwc_vmid),
    .gnode_write   (u_g_node.install_onehot),
    .gnode_fire    (u_g_node.install_fire),
    .gleaf_valid   (u_g_leaf.leaf_valid),
    .gleaf_page    (u_g_leaf.leaf_page),
    .gleaf_size    (u_g_leaf.leaf_size),
    .gleaf_vmid    (u_g_leaf.leaf_vmid),
    .gleaf_write   (u_g_leaf.install_onehot),
    .gleaf_fire    (u_g_leaf.install_fire)
);

`default_nettype wire
