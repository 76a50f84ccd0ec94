[tasks]
mem
mshr
l2
walk
slice
reach
count
contracts

[options]
mem: mode prove
mem: depth 2
mshr: mode prove
mshr: depth 3
l2: mode prove
l2: depth 3
walk: mode prove
walk: depth 3
slice: mode prove
slice: depth 3
reach: mode cover
reach: depth 24
count: mode prove
count: depth 2
contracts: mode prove
contracts: depth 3

[engines]
mem: smtbmc yices
mshr: smtbmc yices
l2: smtbmc yices
walk: smtbmc yices
slice: smtbmc yices
reach: smtbmc yices
count: smtbmc bitwuzla
contracts: smtbmc bitwuzla

[script]
mem: read_slang --allow-use-before-declare -I rtl/include -G NUM_WALK=1 --top bsw_mem \
mem:   rtl/common/bsw_rr_arb.v rtl/mem/bsw_mem.v rtl/sva/bsw_contract_mem.sv \
mem:   rtl/formal/bsw_formal_slice_mem.sv rtl/formal/bsw_formal_bind_slice_mem.sv
mem: prep -top bsw_mem
mshr: read_verilog -formal rtl/formal/bsw_formal_anyconst.v
mshr: read_slang --allow-use-before-declare -I rtl/include -G MSHR_ENTRIES=2 --top bsw_mshr \
mshr:   rtl/common/bsw_rr_arb.v rtl/chk/bsw_chk.v rtl/l2/bsw_l2_cover_miss.v rtl/mshr/bsw_mshr.v \
mshr:   rtl/formal/bsw_formal_slice_mshr.sv rtl/formal/bsw_formal_bind_slice_mshr.sv
mshr: prep -top bsw_mshr
l2: read_verilog -formal rtl/formal/bsw_formal_anyconst.v
l2: read_slang --allow-use-before-declare -I rtl/include -G L2_ROWS=16 -G L2_WAYS=2 -G L2_CAM=2 -G NUM_HARTS=1 \
l2:   -G NUM_WALK=1 --top bsw_l2 rtl/common/bsw_fifo.v rtl/common/bsw_ram_sp_model.v rtl/common/bsw_ram_sp.v \
l2:   rtl/chk/bsw_chk.v rtl/l2/bsw_l2_cover_entry.v rtl/l2/bsw_l2_cover_miss.v rtl/l2/bsw_l2_sa.v \
l2:   rtl/l2/bsw_l2_cam.v rtl/l2/bsw_l2_fence.v rtl/l2/bsw_l2_rsp.v rtl/l2/bsw_l2_park.v rtl/l2/bsw_l2_intake.v rtl/l2/bsw_l2.v \
l2:   rtl/formal/bsw_formal_slice_l2.sv rtl/formal/bsw_formal_bind_slice_l2.sv
l2: prep -top bsw_l2
walk: read_verilog -formal rtl/formal/bsw_formal_anyconst.v
walk: read_slang --allow-use-before-declare -I rtl/include -G NUM_WALK=1 --top bsw_walk \
walk:   rtl/common/bsw_rr_arb.v rtl/chk/bsw_chk.v rtl/walk/bsw_walk_pte.v rtl/walk/bsw_walk_cover.v rtl/walk/bsw_walk_ad.v \
walk:   rtl/walk/bsw_walk_req.v rtl/walk/bsw_walk_step.v rtl/walk/bsw_walk_engine.v rtl/walk/bsw_walk.v \
walk:   rtl/formal/bsw_formal_slice_walk.sv rtl/formal/bsw_formal_bind_slice_walk.sv
walk: prep -top bsw_walk
slice: read_verilog -formal rtl/formal/bsw_formal_anyconst.v
slice: read_slang -D BSW_SLICE_WHOLE -D BSW_SLICE_FENCE_CONTRACT --allow-use-before-declare -I rtl/include -G NUM_HARTS=1 -G NUM_WALK=1 \
slice:   -G L2_ROWS=16 -G L2_WAYS=2 -G L2_CAM=2 -G MSHR_ENTRIES=2 -G PWC_ENTRIES=2 --top bsw_slice \
slice:   rtl/common/bsw_fifo.v rtl/common/bsw_rr_arb.v rtl/common/bsw_ram_sp_model.v rtl/common/bsw_ram_sp.v \
slice:   rtl/chk/bsw_chk.v rtl/l2/bsw_l2_cover_entry.v rtl/l2/bsw_l2_cover_miss.v rtl/l2/bsw_l2_sa.v \
slice:   rtl/l2/bsw_l2_cam.v rtl/l2/bsw_l2_fence.v rtl/l2/bsw_l2_rsp.v rtl/l2/bsw_l2_park.v rtl/l2/bsw_l2_intake.v rtl/l2/bsw_l2.v \
slice:   rtl/mshr/bsw_mshr.v rtl/walk/bsw_walk_pte.v rtl/walk/bsw_walk_cover.v rtl/walk/bsw_walk_ad.v \
slice:   rtl/walk/bsw_walk_req.v rtl/walk/bsw_walk_step.v rtl/walk/bsw_walk_engine.v rtl/walk/bsw_walk.v \
slice:   rtl/pwc/bsw_pwc_pick.v rtl/pwc/bsw_pwc_node.v rtl/pwc/bsw_pwc_leaf.v rtl/pwc/bsw_pwc.v rtl/mem/bsw_mem.v \
slice:   rtl/slice/bsw_slice.v rtl/sva/bsw_contract_mem.sv rtl/sva/bsw_contract_fence.sv \
slice:   rtl/formal/bsw_formal_slice_mem.sv rtl/formal/bsw_formal_bind_slice_mem.sv \
slice:   rtl/formal/bsw_formal_slice_mshr.sv rtl/formal/bsw_formal_bind_slice_mshr.sv \
slice:   rtl/formal/bsw_formal_slice_l2.sv rtl/formal/bsw_formal_bind_slice_l2.sv \
slice:   rtl/formal/bsw_formal_slice_walk.sv rtl/formal/bsw_formal_bind_slice_walk.sv \
slice:   rtl/formal/bsw_formal_slice_once.sv rtl/formal/bsw_formal_bind_slice_once.sv
slice: prep -top bsw_slice
count: read_verilog -formal rtl/formal/bsw_formal_anyconst.v
count: read_slang --allow-use-before-declare -I rtl/include -G NUM_HARTS=1 -G NUM_WALK=1 \
count:   -G L2_ROWS=16 -G L2_WAYS=2 -G L2_CAM=2 -G MSHR_ENTRIES=2 -G PWC_ENTRIES=2 --top bsw_slice \
count:   rtl/common/bsw_fifo.v rtl/common/bsw_rr_arb.v rtl/common/bsw_ram_sp_model.v rtl/common/bsw_ram_sp.v \
count:   rtl/chk/bsw_chk.v rtl/l2/bsw_l2_cover_entry.v rtl/l2/bsw_l2_cover_miss.v rtl/l2/bsw_l2_sa.v \
count:   rtl/l2/bsw_l2_cam.v rtl/l2/bsw_l2_fence.v rtl/l2/bsw_l2_rsp.v rtl/l2/bsw_l2_park.v rtl/l2/bsw_l2_intake.v rtl/l2/bsw_l2.v \
count:   rtl/mshr/bsw_mshr.v rtl/walk/bsw_walk_pte.v rtl/walk/bsw_walk_cover.v rtl/walk/bsw_walk_ad.v \
count:   rtl/walk/bsw_walk_req.v rtl/walk/bsw_walk_step.v rtl/walk/bsw_walk_engine.v rtl/walk/bsw_walk.v \
count:   rtl/pwc/bsw_pwc_pick.v rtl/pwc/bsw_pwc_node.v rtl/pwc/bsw_pwc_leaf.v rtl/pwc/bsw_pwc.v rtl/mem/bsw_mem.v \
count:   rtl/slice/bsw_slice.v rtl/sva/bsw_contract_fence.sv \
count:   rtl/formal/bsw_formal_slice_count.sv rtl/formal/bsw_formal_bind_slice_count.sv
count: prep -top bsw_slice
contracts: read_verilog -formal rtl/formal/bsw_formal_anyconst.v
contracts: read_slang -D BSW_SLICE_WHOLE -D BSW_SLICE_NET_CONTRACT -D BSW_SLICE_COUNT_PROVED -D BSW_SLICE_FENCE_CONTRACT --allow-use-before-declare -I rtl/include -G NUM_HARTS=1 -G NUM_WALK=1 \
contracts:   -G L2_ROWS=16 -G L2_WAYS=2 -G L2_CAM=2 -G MSHR_ENTRIES=2 -G PWC_ENTRIES=2 --top bsw_slice \
contracts:   rtl/common/bsw_fifo.v rtl/common/bsw_rr_arb.v rtl/common/bsw_ram_sp_model.v rtl/common/bsw_ram_sp.v \
contracts:   rtl/chk/bsw_chk.v rtl/l2/bsw_l2_cover_entry.v rtl/l2/bsw_l2_cover_miss.v rtl/l2/bsw_l2_sa.v \
contracts:   rtl/l2/bsw_l2_cam.v rtl/l2/bsw_l2_fence.v rtl/l2/bsw_l2_rsp.v rtl/l2/bsw_l2_park.v rtl/l2/bsw_l2_intake.v rtl/l2/bsw_l2.v \
contracts:   rtl/mshr/bsw_mshr.v rtl/walk/bsw_walk_pte.v rtl/walk/bsw_walk_cover.v rtl/walk/bsw_walk_ad.v \
contracts:   rtl/walk/bsw_walk_req.v rtl/walk/bsw_walk_step.v rtl/walk/bsw_walk_engine.v rtl/walk/bsw_walk.v \
contracts:   rtl/pwc/bsw_pwc_pick.v rtl/pwc/bsw_pwc_node.v rtl/pwc/bsw_pwc_leaf.v rtl/pwc/bsw_pwc.v rtl/mem/bsw_mem.v \
contracts:   rtl/slice/bsw_slice.v rtl/sva/bsw_contract_mem.sv rtl/sva/bsw_contract_slice.sv rtl/sva/bsw_contract_fence.sv \
contracts:   rtl/formal/bsw_formal_slice_mem.sv rtl/formal/bsw_formal_bind_slice_mem.sv \
contracts:   rtl/formal/bsw_formal_slice_mshr.sv rtl/formal/bsw_formal_bind_slice_mshr.sv \
contracts:   rtl/formal/bsw_formal_slice_l2.sv rtl/formal/bsw_formal_bind_slice_l2.sv \
contracts:   rtl/formal/bsw_formal_slice_walk.sv rtl/formal/bsw_formal_bind_slice_walk.sv \
contracts:   rtl/formal/bsw_formal_slice_once.sv rtl/formal/bsw_formal_bind_slice_once.sv \
contracts:   rtl/formal/bsw_formal_slice_count.sv rtl/formal/bsw_formal_bind_slice_count.sv
contracts: prep -top bsw_slice
reach: read_verilog -formal rtl/formal/bsw_formal_anyconst.v
reach: read_slang -D BSW_SLICE_WHOLE -D BSW_SLICE_FENCE_CONTRACT -D BSW_COVER_SLICE --allow-use-before-declare -I rtl/include -G NUM_HARTS=1 -G NUM_WALK=1 \
reach:   -G L2_ROWS=16 -G L2_WAYS=2 -G L2_CAM=2 -G MSHR_ENTRIES=2 -G PWC_ENTRIES=2 --top bsw_slice \
reach:   rtl/common/bsw_fifo.v rtl/common/bsw_rr_arb.v rtl/common/bsw_ram_sp_model.v rtl/common/bsw_ram_sp.v \
reach:   rtl/chk/bsw_chk.v rtl/l2/bsw_l2_cover_entry.v rtl/l2/bsw_l2_cover_miss.v rtl/l2/bsw_l2_sa.v \
reach:   rtl/l2/bsw_l2_cam.v rtl/l2/bsw_l2_fence.v rtl/l2/bsw_l2_rsp.v rtl/l2/bsw_l2_park.v rtl/l2/bsw_l2_intake.v rtl/l2/bsw_l2.v \
reach:   rtl/mshr/bsw_mshr.v rtl/walk/bsw_walk_pte.v rtl/walk/bsw_walk_cover.v rtl/walk/bsw_walk_ad.v \
reach:   rtl/walk/bsw_walk_req.v rtl/walk/bsw_walk_step.v rtl/walk/bsw_walk_engine.v rtl/walk/bsw_walk.v \
reach:   rtl/pwc/bsw_pwc_pick.v rtl/pwc/bsw_pwc_node.v rtl/pwc/bsw_pwc_leaf.v rtl/pwc/bsw_pwc.v rtl/mem/bsw_mem.v \
reach:   rtl/slice/bsw_slice.v rtl/sva/bsw_contract_mem.sv rtl/sva/bsw_contract_fence.sv \
reach:   rtl/formal/bsw_formal_slice_mem.sv rtl/formal/bsw_formal_bind_slice_mem.sv \
reach:   rtl/formal/bsw_formal_slice_mshr.sv rtl/formal/bsw_formal_bind_slice_mshr.sv \
reach:   rtl/formal/bsw_formal_slice_l2.sv rtl/formal/bsw_formal_bind_slice_l2.sv \
reach:   rtl/formal/bsw_formal_slice_walk.sv rtl/formal/bsw_formal_bind_slice_walk.sv \
reach:   rtl/formal/bsw_formal_slice_once.sv rtl/formal/bsw_formal_bind_slice_once.sv
reach: prep -top bsw_slice
memory_map
opt -fast

[files]
rtl ../rtl
