[tasks]
ci
once
fence
reach

[options]
ci: mode bmc
ci: depth 12
once: mode bmc
once: depth 40
fence: mode bmc
fence: depth 40
reach: mode cover
reach: depth 60

[engines]
smtbmc yices

[script]
read_verilog -formal bsw_formal_anyconst.v bsw_formal_anyseq.v
ci: read_slang -D BSW_CHECK_TOP_ONCE -D BSW_CHECK_TOP_FENCE --allow-use-before-declare -I . --top bsw_top_formal \
once: read_slang -D BSW_CHECK_TOP_ONCE --allow-use-before-declare -I . --top bsw_top_formal \
reach: read_slang -D BSW_COVER_TOP -D BSW_CHECK_TOP_FENCE --allow-use-before-declare -I . --top bsw_top_formal \
fence: read_slang -D BSW_CHECK_TOP_FENCE --allow-use-before-declare -I . --top bsw_top_formal \
  bsw_fifo.v \
  bsw_rr_arb.v \
  bsw_ram_sp_model.v \
  bsw_ram_sp.v \
  bsw_chk.v \
  bsw_l1_cover.v \
  bsw_l1_array.v \
  bsw_l1_fence.v \
  bsw_l1_slots.v \
  bsw_l1.v \
  bsw_net.v \
  bsw_l2_cover_entry.v \
  bsw_l2_cover_miss.v \
  bsw_l2_sa.v \
  bsw_l2_cam.v \
  bsw_l2_fence.v \
  bsw_l2_rsp.v \
  bsw_l2.v \
  bsw_mshr.v \
  bsw_walk_pte.v \
  bsw_walk_cover.v \
  bsw_walk_engine.v \
  bsw_walk.v \
  bsw_pwc_pick.v \
  bsw_pwc_node.v \
  bsw_pwc_leaf.v \
  bsw_pwc.v \
  bsw_mem.v \
  bsw_slice.v \
  bsw_shoot.v \
  bsw_regs.v \
  bsw_top.v \
  bsw_top_formal.v \
  bsw_formal_top_env.sv bsw_formal_bind_top.sv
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
../rtl/formal/bsw_formal_anyconst.v
../rtl/formal/bsw_formal_anyseq.v
../rtl/formal/bsw_formal_top_env.sv
../rtl/formal/bsw_formal_bind_top.sv
