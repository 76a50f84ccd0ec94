// Walk unit fence formal check binding
`default_nettype none

bind bsw_walk bsw_formal_walk_fence #(
    .NUM_WALK(NUM_WALK)
) u_formal_walk_fence (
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
    .eng_rsp_valid          (eng_rsp_valid),
    .eng_rsp_msg            (eng_rsp_msg),
    .rsp_load               (rsp_load),
    .ins_found              (ins_found),
    .sf_msg_q               (sf_msg_q),
    .sf_start_q             (sf_start_q),
    .sf_finish_q            (sf_finish_q),
    .eng_state              (g_engine[0].u_engine.u_step.eng_state),
    .eng_virt               (g_engine[0].u_engine.u_req.req_virt),
    .eng_vmid               (g_engine[0].u_engine.u_req.req_vmid),
    .eng_s1_mode            (g_engine[0].u_engine.u_req.req_s1_mode),
    .eng_asid               (g_engine[0].u_engine.u_req.req_asid),
    .eng_global             (g_engine[0].u_engine.eng_global),
    .mem_req_valid          (mem_req_valid[0]),
    .mem_req_ready          (mem_req_ready[0]),
    .eng_in_lookup          (g_engine[0].u_engine.eng_in_lookup),
    .eng_vs_done            (g_engine[0].u_engine.eng_vs_done),
    .eng_vs_size            (g_engine[0].u_engine.eng_vs_size),
    .eng_vs_level           (g_engine[0].u_engine.eng_vs_level),
    .eng_vpn                (g_engine[0].u_engine.u_req.req_vpn),
    .eng_phase_g            (g_engine[0].u_engine.eng_phase_g),
    .eng_s1_on              (g_engine[0].u_engine.eng_s1_on),
    .eng_s2_on              (g_engine[0].u_engine.eng_s2_on),
    .walk_ac_lost           (walk_ac_lost),
    .eng_g_final            (g_engine[0].u_engine.eng_g_final),
    .pte_size               (g_engine[0].u_engine.pte_size),
    .eng_g_write            (g_engine[0].u_engine.eng_g_write),
    .ad_state               (g_engine[0].u_engine.u_ad.ad_state)
);

`default_nettype wire
