// Walk unit answer formal check binding
`default_nettype none

bind bsw_walk bsw_formal_slice_walk #(
    .INDEX_W(BSW_WREQ_MSHR_W)
) u_formal_slice_walk (
    .clk(clk),
    .rst_n(rst_n),
    .walk_req_valid(walk_req_valid),
    .walk_req_ready(walk_req_ready),
    .walk_req_index(walk_req_msg[BSW_WREQ_MSHR_LSB+:BSW_WREQ_MSHR_W]),
    .walk_rsp_valid(walk_rsp_valid),
    .walk_rsp_ready(walk_rsp_ready),
    .walk_rsp_index(walk_rsp_msg[BSW_WRSP_MSHR_LSB+:BSW_WREQ_MSHR_W]),
    .engine_busy(!eng_idle[0]),
    .engine_index(eng_rsp_msg[BSW_WRSP_MSHR_LSB+:BSW_WREQ_MSHR_W]),
    .engine_state(g_engine[0].u_engine.u_step.eng_state),
    .engine_address_low({
      g_engine[0].u_engine.u_step.eng_pte_addr[2:0],
      g_engine[0].u_engine.u_step.eng_gl_addr[2:0],
      g_engine[0].u_engine.u_step.eng_vs_addr[2:0],
      g_engine[0].u_engine.u_step.eng_target_offset[2:0]
    })
);

`default_nettype wire
