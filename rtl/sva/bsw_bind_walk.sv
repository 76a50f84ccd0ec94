// Walk unit and memory port checker bindings
bind bsw_walk bsw_walk_sva #(
    .NUM_WALK(NUM_WALK)
) u_walk_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .walk_req_valid (walk_req_valid),
    .walk_req_ready (walk_req_ready),
    .walk_req_msg   (walk_req_msg),
    .walk_rsp_valid (walk_rsp_valid),
    .walk_rsp_ready (walk_rsp_ready),
    .walk_rsp_msg   (walk_rsp_msg),
    .sf_start_valid (sf_start_valid),
    .sf_finish_valid(sf_finish_valid),
    .mem_req_valid  (mem_req_valid),
    .mem_req_ready  (mem_req_ready),
    .mem_req_addr   (mem_req_addr),
    .mem_req_atomic (mem_req_atomic),
    .mem_req_set_d  (mem_req_set_d),
    .mem_req_pte    (mem_req_pte),
    .mem_req_abandon(mem_req_abandon),
    .mem_rsp_valid  (mem_rsp_valid),
    .walk_ac_lost   (walk_ac_lost),
    .eng_ac_lost    (eng_ac_lost),
    .disp_fire      (disp_fire),
    .disp_onehot    (disp_onehot)
);

bind bsw_mem bsw_mem_sva #(
    .NUM_WALK(NUM_WALK)
) u_mem_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .mem_req_valid(mem_req_valid),
    .mem_req_ready(mem_req_ready),
    .mem_rsp_valid(mem_rsp_valid),
    .pmp_req_valid(pmp_req_valid),
    .pmp_req_ready(pmp_req_ready),
    .pmp_req_pa   (pmp_req_pa),
    .pmp_rsp_valid(pmp_rsp_valid),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_arid   (m_axi_arid),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arsize (m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .m_axi_rid    (m_axi_rid),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_bready (m_axi_bready),
    .cnt_walk_read(cnt_walk_read),
    .ring_count   (ring_count),
    .trk_busy     (trk_busy)
);

bind bsw_pwc_node bsw_pwc_sva #(
    .PWC_ENTRIES(PWC_ENTRIES),
    .LEAF       (0)
) u_node_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .hit_live      (hit_live),
    .hit_pick      (hit_pick),
    .install_onehot(install_onehot)
);

bind bsw_pwc_leaf bsw_pwc_sva #(
    .PWC_ENTRIES(PWC_ENTRIES),
    .LEAF       (1)
) u_leaf_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .hit_live      (hit_live),
    .hit_pick      (hit_live),
    .install_onehot(install_onehot)
);

bind bsw_walk_engine bsw_walk_engine_sva u_engine_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .eng_start      (eng_start),
    .eng_start_msg  (eng_start_msg),
    .eng_read_valid (eng_read_valid),
    .eng_read_atomic(eng_read_atomic),
    .eng_read_set_d (eng_read_set_d),
    .eng_read_pte   (eng_read_pte),
    .eng_phase_g    (eng_phase_g),
    .eng_g_final    (eng_g_final),
    .eng_g_write    (eng_g_write)
);
