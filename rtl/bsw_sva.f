rtl/sva/bsw_l1_sva.sv
rtl/sva/bsw_bind_l1.sv
rtl/sva/bsw_net_sva.sv
rtl/sva/bsw_bind_net.sv
rtl/sva/bsw_contract_slice.sv
rtl/sva/bsw_bind_contract_slice.sv
rtl/sva/bsw_l2_sva.sv
rtl/sva/bsw_mshr_sva.sv
rtl/sva/bsw_bind_l2.sv
rtl/sva/bsw_walk_sva.sv
rtl/sva/bsw_walk_engine_sva.sv
rtl/sva/bsw_walk_ad_sva.sv
rtl/sva/bsw_mem_sva.sv
rtl/sva/bsw_pwc_sva.sv
rtl/sva/bsw_bind_walk.sv
rtl/sva/bsw_shoot_sva.sv
rtl/sva/bsw_bind_shoot.sv
rtl/sva/bsw_contract_fence.sv
rtl/sva/bsw_bind_contract_fence.sv
rtl/sva/bsw_contract_seq.sv
rtl/sva/bsw_bind_contract_seq.sv
rtl/sva/bsw_contract_count.sv
rtl/sva/bsw_bind_contract_count.sv
rtl/sva/bsw_top_sva.sv
rtl/sva/bsw_bind_top.sv
rtl/sva/bsw_age_sva.sv
rtl/sva/bsw_age_ring_sva.sv
rtl/sva/bsw_age_net_sva.sv
rtl/sva/bsw_bind_age.sv
rtl/sva/bsw_contract_mem.sv
rtl/sva/bsw_bind_contract_mem.sv
rtl/sva/bsw_formal_twin_l1_array.sv
rtl/sva/bsw_contract_l1.sv
rtl/sva/bsw_bind_contract_l1.sv
rtl/sva/bsw_formal_twin_l1_fill.sv
rtl/sva/bsw_formal_twin_l1_answer.sv
rtl/sva/bsw_formal_twin_l2_cam.sv
rtl/sva/bsw_formal_twin_l2_sa.sv
rtl/sva/bsw_formal_twin_l2_pipe.sv
rtl/sva/bsw_formal_twin_pwc_node.sv
rtl/sva/bsw_formal_twin_pwc_leaf.sv
rtl/sva/bsw_formal_twins.sv
rtl/sva/bsw_formal_twin_top.sv
rtl/sva/bsw_formal_twin_bind_top.sv
rtl/sva/bsw_formal_twin_shoot.sv
rtl/sva/bsw_formal_twin_bind_shoot.sv
rtl/sva/bsw_formal_twin_net.sv
rtl/sva/bsw_formal_twin_bind_net.sv
rtl/sva/bsw_formal_twin_slice_l2.sv
rtl/sva/bsw_formal_twin_slice_mshr.sv
rtl/sva/bsw_formal_twin_slice_walk.sv
rtl/sva/bsw_formal_twin_bind_slice.sv
rtl/sva/bsw_formal_twin_l2_fence.sv
rtl/sva/bsw_formal_twin_walk_fence.sv
rtl/sva/bsw_formal_twin_pwc_fence.sv
rtl/sva/bsw_formal_twin_l2_stamp.sv
rtl/sva/bsw_formal_twin_l2_fenced.sv
rtl/sva/bsw_formal_twin_mshr_stamp.sv
rtl/sva/bsw_formal_twin_bind_fence.sv
rtl/sva/bsw_formal_twin_bind_l2_fenced.sv
