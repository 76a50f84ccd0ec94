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
    .sf_msg         (sf_msg),
    .sf_seq         (sf_seq),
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
    .walk_aged      (walk_aged),
    .rsp_load       (rsp_load),
    .rsp_grant      (rsp_grant),
    .disp_fire      (disp_fire),
    .disp_onehot    (disp_onehot)
);

bind bsw_mem bsw_mem_sva #(
    .NUM_WALK(NUM_WALK)
) u_mem_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .mem_req_valid  (mem_req_valid),
    .mem_req_ready  (mem_req_ready),
    .mem_req_abandon(mem_req_abandon),
    .mem_rsp_valid  (mem_rsp_valid),
    .ac_hold        (ac_hold),
    .ac_issued      (ac_issued),
    .ac_waiting     (ac_waiting),
    .pmp_req_valid  (pmp_req_valid),
    .pmp_req_ready  (pmp_req_ready),
    .pmp_req_pa     (pmp_req_pa),
    .pmp_req_write  (pmp_req_write),
    .pmp_rsp_valid  (pmp_rsp_valid),
    .m_axi_arvalid  (m_axi_arvalid),
    .m_axi_arready  (m_axi_arready),
    .m_axi_arid     (m_axi_arid),
    .m_axi_araddr   (m_axi_araddr),
    .m_axi_arlen    (m_axi_arlen),
    .m_axi_arsize   (m_axi_arsize),
    .m_axi_arburst  (m_axi_arburst),
    .m_axi_rvalid   (m_axi_rvalid),
    .m_axi_rready   (m_axi_rready),
    .m_axi_rid      (m_axi_rid),
    .m_axi_awvalid  (m_axi_awvalid),
    .m_axi_awready  (m_axi_awready),
    .m_axi_awid     (m_axi_awid),
    .m_axi_awaddr   (m_axi_awaddr),
    .m_axi_awlen    (m_axi_awlen),
    .m_axi_awsize   (m_axi_awsize),
    .m_axi_awburst  (m_axi_awburst),
    .m_axi_awatop   (m_axi_awatop),
    .m_axi_wvalid   (m_axi_wvalid),
    .m_axi_wready   (m_axi_wready),
    .m_axi_wdata    (m_axi_wdata),
    .m_axi_wstrb    (m_axi_wstrb),
    .m_axi_wlast    (m_axi_wlast),
    .m_axi_bvalid   (m_axi_bvalid),
    .m_axi_bready   (m_axi_bready),
    .m_axi_bid      (m_axi_bid),
    .cnt_walk_read  (cnt_walk_read),
    .cnt_ac_issue   (cnt_ac_issue),
    .ring_count     (ring_count),
    .trk_busy       (trk_busy),
    .ac_park        (ac_park),
    .issue_owner    (issue_owner),
    .ac_wait        (ac_wait),
    .ac_launch      (ac_launch),
    .trk_orphan     (trk_orphan),
    .trk_atomic     (trk_atomic)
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
    .clk             (clk),
    .rst_n           (rst_n),
    .eng_start       (eng_start),
    .eng_start_msg   (eng_start_msg),
    .eng_read_valid  (eng_read_valid),
    .eng_read_atomic (eng_read_atomic),
    .eng_read_set_d  (eng_read_set_d),
    .eng_read_pte    (eng_read_pte),
    .eng_phase_g     (eng_phase_g),
    .eng_g_final     (eng_g_final),
    .eng_g_write     (eng_g_write),
    .eng_read_abandon(eng_read_abandon),
    .eng_walking     (!eng_done),
    .sf_msg          (sf_msg_q)
);

bind bsw_walk_ad bsw_walk_ad_sva u_ad_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .ad_start     (ad_start),
    .ad_cancel    (ad_cancel),
    .ad_state     (ad_state),
    .ad_read_valid(ad_read_valid),
    .ad_read_ready(ad_read_ready),
    .ad_rsp_valid (ad_rsp_valid),
    .ad_check     (ad_check),
    .ad_lost      (ad_lost)
);
