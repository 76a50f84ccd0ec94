[tasks]
seq
far
walk
pwc
l2
l2fence
l2addr
mshr
slice

[options]
seq: mode prove
far: mode prove
walk: mode prove
pwc: mode prove
l2: mode prove
l2fence: mode prove
l2addr: mode bmc
mshr: mode prove
seq: depth 3
far: depth 2
walk: depth 3
pwc: depth 2
l2: depth 3
l2fence: depth 3
l2addr: depth 13
mshr: depth 2
slice: mode bmc
slice: depth 17

[engines]
seq: smtbmc yices
far: smtbmc bitwuzla
walk: smtbmc yices
pwc: smtbmc yices
l2: smtbmc yices
l2fence: smtbmc yices
l2addr: smtbmc yices
mshr: smtbmc yices
slice: smtbmc bitwuzla

[script]
read_verilog -formal rtl/formal/bsw_formal_anyconst.v
seq: read_slang -D BSW_CHECK_LEMMA --allow-use-before-declare -I rtl/include --top bsw_l2_fence \
seq:   rtl/common/bsw_fifo.v rtl/l2/bsw_l2_cover_entry.v rtl/l2/bsw_l2_cover_miss.v rtl/l2/bsw_l2_fence.v \
seq:   rtl/sva/bsw_contract_fence.sv rtl/sva/bsw_contract_seq.sv rtl/formal/bsw_formal_l2_fence.sv rtl/formal/bsw_formal_bind_l2_fence.sv
far: read_slang --allow-use-before-declare -I rtl/include --top bsw_l2_fence \
far:   rtl/common/bsw_fifo.v rtl/l2/bsw_l2_cover_entry.v rtl/l2/bsw_l2_cover_miss.v rtl/l2/bsw_l2_fence.v \
far:   rtl/formal/bsw_formal_l2_far.sv rtl/formal/bsw_formal_bind_l2_far.sv
walk: read_slang -D BSW_CHECK_LEMMA --allow-use-before-declare -I rtl/include -G NUM_WALK=1 --top bsw_walk \
walk:   rtl/common/bsw_rr_arb.v rtl/chk/bsw_chk.v rtl/walk/bsw_walk_pte.v rtl/walk/bsw_walk_cover.v rtl/walk/bsw_walk_ad.v \
walk:   rtl/walk/bsw_walk_req.v rtl/walk/bsw_walk_step.v rtl/walk/bsw_walk_engine.v rtl/walk/bsw_walk.v \
walk:   rtl/sva/bsw_contract_seq.sv rtl/formal/bsw_formal_walk_fence.sv rtl/formal/bsw_formal_bind_walk_fence.sv
pwc: read_slang --allow-use-before-declare -I rtl/include -G PWC_ENTRIES=2 --top bsw_pwc \
pwc:   rtl/pwc/bsw_pwc_pick.v rtl/pwc/bsw_pwc_node.v rtl/pwc/bsw_pwc_leaf.v rtl/pwc/bsw_pwc.v \
pwc:   rtl/formal/bsw_formal_pwc_fence.sv rtl/formal/bsw_formal_bind_pwc_fence.sv
l2: read_slang -D BSW_CHECK_LEMMA --allow-use-before-declare -I rtl/include -G L2_ROWS=16 -G L2_WAYS=2 \
l2:   -G L2_CAM=2 -G NUM_HARTS=1 -G NUM_WALK=1 --top bsw_l2 \
l2:   rtl/common/bsw_fifo.v rtl/common/bsw_ram_sp_model.v rtl/common/bsw_ram_sp.v rtl/chk/bsw_chk.v \
l2:   rtl/l2/bsw_l2_cover_entry.v rtl/l2/bsw_l2_cover_miss.v rtl/l2/bsw_l2_sa.v rtl/l2/bsw_l2_cam.v \
l2:   rtl/l2/bsw_l2_fence.v rtl/l2/bsw_l2_rsp.v rtl/l2/bsw_l2_park.v rtl/l2/bsw_l2_intake.v rtl/l2/bsw_l2.v \
l2:   rtl/sva/bsw_contract_fence.sv rtl/sva/bsw_contract_seq.sv rtl/formal/bsw_formal_l2_fence.sv rtl/formal/bsw_formal_bind_l2_fence.sv \
l2:   rtl/formal/bsw_formal_l2_stamp.sv rtl/formal/bsw_formal_bind_l2_stamp.sv
mshr: read_slang -D BSW_CHECK_LEMMA --allow-use-before-declare -I rtl/include -G MSHR_ENTRIES=2 --top bsw_mshr \
mshr:   rtl/common/bsw_rr_arb.v rtl/chk/bsw_chk.v rtl/l2/bsw_l2_cover_miss.v rtl/mshr/bsw_mshr.v \
mshr:   rtl/formal/bsw_formal_mshr_stamp.sv rtl/formal/bsw_formal_bind_mshr_stamp.sv
l2fence: read_slang -D BSW_CHECK_LEMMA --allow-use-before-declare -I rtl/include -G L2_ROWS=16 -G L2_WAYS=2 \
l2fence:   -G L2_CAM=2 -G NUM_HARTS=1 -G NUM_WALK=1 --top bsw_l2 \
l2fence:   rtl/common/bsw_fifo.v rtl/common/bsw_ram_sp_model.v rtl/common/bsw_ram_sp.v rtl/chk/bsw_chk.v \
l2fence:   rtl/l2/bsw_l2_cover_entry.v rtl/l2/bsw_l2_cover_miss.v rtl/l2/bsw_l2_sa.v rtl/l2/bsw_l2_cam.v \
l2fence:   rtl/l2/bsw_l2_fence.v rtl/l2/bsw_l2_rsp.v rtl/l2/bsw_l2_park.v rtl/l2/bsw_l2_intake.v rtl/l2/bsw_l2.v \
l2fence:   rtl/sva/bsw_contract_fence.sv rtl/sva/bsw_contract_seq.sv rtl/formal/bsw_formal_l2_fence.sv rtl/formal/bsw_formal_bind_l2_fence.sv \
l2fence:   rtl/formal/bsw_formal_l2_fenced.sv rtl/formal/bsw_formal_bind_l2_fenced.sv
l2addr: read_slang -D BSW_CHECK_BANK_ADDRESS --allow-use-before-declare -I rtl/include -G L2_ROWS=16 -G L2_WAYS=2 \
l2addr:   -G L2_CAM=2 -G NUM_HARTS=1 -G NUM_WALK=1 --top bsw_l2 \
l2addr:   rtl/common/bsw_fifo.v rtl/common/bsw_ram_sp_model.v rtl/common/bsw_ram_sp.v rtl/chk/bsw_chk.v \
l2addr:   rtl/l2/bsw_l2_cover_entry.v rtl/l2/bsw_l2_cover_miss.v rtl/l2/bsw_l2_sa.v rtl/l2/bsw_l2_cam.v \
l2addr:   rtl/l2/bsw_l2_fence.v rtl/l2/bsw_l2_rsp.v rtl/l2/bsw_l2_park.v rtl/l2/bsw_l2_intake.v rtl/l2/bsw_l2.v \
l2addr:   rtl/sva/bsw_contract_fence.sv rtl/sva/bsw_contract_seq.sv rtl/formal/bsw_formal_l2_fence.sv rtl/formal/bsw_formal_bind_l2_fence.sv \
l2addr:   rtl/formal/bsw_formal_l2_fenced.sv rtl/formal/bsw_formal_bind_l2_fenced.sv
slice: read_slang -D BSW_CHECK_LEMMA --allow-use-before-declare -I rtl/include -G NUM_HARTS=1 -G NUM_WALK=1 \
slice:   -G L2_ROWS=16 -G L2_WAYS=2 -G L2_CAM=2 -G MSHR_ENTRIES=2 -G PWC_ENTRIES=2 --top bsw_slice \
slice:   rtl/common/bsw_fifo.v rtl/common/bsw_rr_arb.v rtl/common/bsw_ram_sp_model.v rtl/common/bsw_ram_sp.v \
slice:   rtl/chk/bsw_chk.v rtl/l2/bsw_l2_cover_entry.v rtl/l2/bsw_l2_cover_miss.v rtl/l2/bsw_l2_sa.v \
slice:   rtl/l2/bsw_l2_cam.v rtl/l2/bsw_l2_fence.v rtl/l2/bsw_l2_rsp.v rtl/l2/bsw_l2_park.v rtl/l2/bsw_l2_intake.v rtl/l2/bsw_l2.v \
slice:   rtl/mshr/bsw_mshr.v rtl/walk/bsw_walk_pte.v rtl/walk/bsw_walk_cover.v rtl/walk/bsw_walk_ad.v \
slice:   rtl/walk/bsw_walk_req.v rtl/walk/bsw_walk_step.v rtl/walk/bsw_walk_engine.v rtl/walk/bsw_walk.v \
slice:   rtl/pwc/bsw_pwc_pick.v rtl/pwc/bsw_pwc_node.v rtl/pwc/bsw_pwc_leaf.v rtl/pwc/bsw_pwc.v \
slice:   rtl/mem/bsw_mem.v rtl/slice/bsw_slice.v \
slice:   rtl/sva/bsw_contract_fence.sv rtl/sva/bsw_contract_seq.sv rtl/formal/bsw_formal_l2_fence.sv rtl/formal/bsw_formal_bind_l2_fence.sv \
slice:   rtl/sva/bsw_contract_slice.sv rtl/sva/bsw_contract_mem.sv \
slice:   rtl/formal/bsw_formal_slice_fence.sv rtl/formal/bsw_formal_bind_slice_fence.sv
seq: prep -top bsw_l2_fence
far: prep -top bsw_l2_fence
walk: prep -top bsw_walk
pwc: prep -top bsw_pwc
l2: prep -top bsw_l2
l2fence: prep -top bsw_l2
l2addr: prep -top bsw_l2
mshr: prep -top bsw_mshr
slice: prep -top bsw_slice
memory_map
opt -fast

[files]
rtl ../rtl
