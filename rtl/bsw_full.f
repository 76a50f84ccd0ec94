+incdir+rtl/include
rtl/common/bsw_fifo.v
rtl/common/bsw_rr_arb.v
rtl/common/bsw_ram_sp_model.v
rtl/common/bsw_ram_sp.v
rtl/chk/bsw_chk.v
rtl/l1/bsw_l1_cover.v
rtl/l1/bsw_l1_seq_place.v
rtl/l1/bsw_l1_array.v
rtl/l1/bsw_l1_fence.v
rtl/l1/bsw_l1_slots.v
rtl/l1/bsw_l1.v
rtl/net/bsw_net.v
rtl/l2/bsw_l2_cover_entry.v
rtl/l2/bsw_l2_cover_miss.v
rtl/l2/bsw_l2_sa.v
rtl/l2/bsw_l2_cam.v
rtl/l2/bsw_l2_fence.v
rtl/l2/bsw_l2_rsp.v
rtl/l2/bsw_l2_park.v
rtl/l2/bsw_l2_intake.v
rtl/l2/bsw_l2.v
rtl/mshr/bsw_mshr.v
rtl/walk/bsw_walk_pte.v
rtl/walk/bsw_walk_cover.v
rtl/walk/bsw_walk_ad.v
rtl/walk/bsw_walk_req.v
rtl/walk/bsw_walk_step.v
rtl/walk/bsw_walk_engine.v
rtl/walk/bsw_walk.v
rtl/pwc/bsw_pwc_pick.v
rtl/pwc/bsw_pwc_node.v
rtl/pwc/bsw_pwc_leaf.v
rtl/pwc/bsw_pwc.v
rtl/mem/bsw_mem.v
rtl/slice/bsw_slice.v
rtl/shoot/bsw_shoot.v
rtl/regs/bsw_regs.v
rtl/bsw_top.v
