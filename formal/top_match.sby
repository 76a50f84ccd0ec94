[tasks]
match
sa
sa_full
sa_reach

[options]
match: mode prove
match: depth 3
sa: mode bmc
sa: depth 12
sa_full: mode prove
sa_full: depth 4
sa_reach: mode cover
sa_reach: depth 60

[engines]
smtbmc yices

[script]
match: read_slang -D BSW_FORMAL_TOP -D BSW_CHECK_MATCH -D BSW_CHECK_STRENGTHEN --allow-use-before-declare -I . --top bsw_top_formal \
sa: read_slang -D BSW_FORMAL_TOP -D BSW_CHECK_MATCH --allow-use-before-declare -I . --top bsw_top_formal \
sa_full: read_slang -D BSW_FORMAL_TOP -D BSW_CHECK_MATCH --allow-use-before-declare -I . --top bsw_top_formal \
sa_reach: read_slang -D BSW_FORMAL_TOP -D BSW_COVER_FILL --allow-use-before-declare -I . --top bsw_top_formal \
  bsw_fifo.v bsw_rr_arb.v bsw_ram_sp_model.v bsw_ram_sp.v bsw_chk.v bsw_l1_cover.v \
  bsw_l1_array.v bsw_l1_fence.v bsw_l1_slots.v bsw_l1.v bsw_net.v bsw_l2_cover_entry.v \
  bsw_l2_cover_miss.v bsw_l2_sa.v bsw_l2_cam.v bsw_l2_fence.v bsw_l2_rsp.v bsw_l2.v \
  bsw_mshr.v bsw_walk_pte.v bsw_walk_cover.v bsw_walk_engine.v bsw_walk.v bsw_pwc_pick.v \
  bsw_pwc_node.v bsw_pwc_leaf.v bsw_pwc.v bsw_mem.v bsw_slice.v bsw_shoot.v bsw_regs.v \
  bsw_top.v bsw_top_formal.v \
match: bsw_formal_l1_array.sv bsw_formal_bind_l1_array.sv bsw_formal_l2_cam.sv bsw_formal_bind_l2_cam.sv \
match: bsw_formal_pwc_node.sv bsw_formal_bind_pwc_node.sv bsw_formal_pwc_leaf.sv bsw_formal_bind_pwc_leaf.sv
sa: bsw_formal_l2_sa.sv bsw_formal_bind_l2_sa.sv
sa_full: bsw_formal_l2_sa.sv bsw_formal_bind_l2_sa.sv
sa_reach: bsw_formal_l2_sa.sv bsw_formal_bind_l2_sa.sv
prep -top bsw_top_formal
memory_map
opt -fast

[files]
../rtl/include/bsw_defs.vh
../rtl/include/bsw_l1.vh
../rtl/include/bsw_l2.vh
../rtl/include/bsw_walk.vh
../rtl/common/bsw_fifo.v
../rtl/common/bsw_rr_arb.v
../rtl/common/bsw_ram_sp_model.v
../rtl/common/bsw_ram_sp.v
../rtl/chk/bsw_chk.v
../rtl/l1/bsw_l1_cover.v
../rtl/l1/bsw_l1_array.v
../rtl/l1/bsw_l1_fence.v
../rtl/l1/bsw_l1_slots.v
../rtl/l1/bsw_l1.v
../rtl/net/bsw_net.v
../rtl/l2/bsw_l2_cover_entry.v
../rtl/l2/bsw_l2_cover_miss.v
../rtl/l2/bsw_l2_sa.v
../rtl/l2/bsw_l2_cam.v
../rtl/l2/bsw_l2_fence.v
../rtl/l2/bsw_l2_rsp.v
../rtl/l2/bsw_l2.v
../rtl/mshr/bsw_mshr.v
../rtl/walk/bsw_walk_pte.v
../rtl/walk/bsw_walk_cover.v
../rtl/walk/bsw_walk_engine.v
../rtl/walk/bsw_walk.v
../rtl/pwc/bsw_pwc_pick.v
../rtl/pwc/bsw_pwc_node.v
../rtl/pwc/bsw_pwc_leaf.v
../rtl/pwc/bsw_pwc.v
../rtl/mem/bsw_mem.v
../rtl/slice/bsw_slice.v
../rtl/shoot/bsw_shoot.v
../rtl/regs/bsw_regs.v
../rtl/bsw_top.v
../rtl/formal/bsw_top_formal.v
../rtl/formal/bsw_formal_l1_array.sv
../rtl/formal/bsw_formal_bind_l1_array.sv
../rtl/formal/bsw_formal_l2_cam.sv
../rtl/formal/bsw_formal_bind_l2_cam.sv
../rtl/formal/bsw_formal_pwc_node.sv
../rtl/formal/bsw_formal_bind_pwc_node.sv
../rtl/formal/bsw_formal_pwc_leaf.sv
../rtl/formal/bsw_formal_bind_pwc_leaf.sv
../rtl/formal/bsw_formal_l2_sa.sv
../rtl/formal/bsw_formal_bind_l2_sa.sv
