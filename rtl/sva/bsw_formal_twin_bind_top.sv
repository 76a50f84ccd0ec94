// Cluster formal twin check binding
`default_nettype none

bind bsw_top bsw_formal_twin_top #(
    .NUM_HARTS   (NUM_HARTS),
    .NUM_SLICES  (NUM_SLICES),
    .NUM_WALK    (NUM_WALK),
    .MSHR_ENTRIES(MSHR_ENTRIES)
) u_twin_top (
    .clk         (clk),
    .rst_n       (rst_n),
    .treq_valid  (treq_valid),
    .treq_ready  (treq_ready),
    .treq_id     (treq_id),
    .treq_va     (treq_va),
    .treq_priv   (treq_priv),
    .treq_virt   (treq_virt),
    .trsp_valid  (trsp_valid),
    .trsp_ready  (trsp_ready),
    .trsp_id     (trsp_id),
    .trsp_pa     (trsp_pa),
    .trsp_fault  (trsp_fault),
    .ctx_valid   (ctx_valid),
    .ctx_ready   (ctx_ready),
    .ctx_sel     (ctx_sel),
    .ctx_data    (ctx_data),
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
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .m_axi_rdata (m_axi_rdata),
    .hold_limit  (u_top_sva.hold_limit),
    .walk_limit  (u_top_sva.walk_limit),
    .lost_count  (u_top_sva.lost_count)
);

`default_nettype wire
