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
    .eng_global             (g_engine[0].u_engine.eng_global)
);

`default_nettype wire
