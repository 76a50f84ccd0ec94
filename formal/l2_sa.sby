[tasks]
match
lemmas
ind
reach
row watch
row_reach watch

[options]
match: mode bmc
match: depth 7
lemmas: mode prove
lemmas: depth 1
ind: mode prove
ind: depth 1
reach: mode cover
reach: depth 16
row: mode prove
row: depth 1
row_reach: mode cover
row_reach: depth 12

[engines]
match: abc bmc3
lemmas: smtbmc yices
ind: smtbmc yices
reach: smtbmc yices
row: smtbmc bitwuzla
row_reach: smtbmc yices

[script]
read_verilog -formal rtl/formal/bsw_formal_anyconst.v
watch: read_verilog -formal rtl/formal/bsw_formal_anyseq.v
match: read_slang -D BSW_CHECK_MATCH --allow-use-before-declare -I rtl/include -G L2_ROWS=16 -G L2_WAYS=2 -G L2_CAM=2 --top bsw_l2 \
reach: read_slang -D BSW_COVER_FILL --allow-use-before-declare -I rtl/include -G L2_ROWS=16 -G L2_WAYS=2 -G L2_CAM=2 --top bsw_l2 \
match: rtl/common/bsw_fifo.v rtl/chk/bsw_chk.v rtl/l2/bsw_l2_cover_entry.v rtl/l2/bsw_l2_cover_miss.v \
match: rtl/l2/bsw_l2_cam.v rtl/l2/bsw_l2_fence.v rtl/l2/bsw_l2_rsp.v rtl/l2/bsw_l2_park.v rtl/l2/bsw_l2_intake.v rtl/l2/bsw_l2.v \
reach: rtl/common/bsw_fifo.v rtl/chk/bsw_chk.v rtl/l2/bsw_l2_cover_entry.v rtl/l2/bsw_l2_cover_miss.v \
reach: rtl/l2/bsw_l2_cam.v rtl/l2/bsw_l2_fence.v rtl/l2/bsw_l2_rsp.v rtl/l2/bsw_l2_park.v rtl/l2/bsw_l2_intake.v rtl/l2/bsw_l2.v \
lemmas: read_slang -D BSW_CHECK_STRENGTHEN -D BSW_SA_ALONE --allow-use-before-declare -I rtl/include -G L2_ROWS=16 -G L2_WAYS=2 --top bsw_l2_sa \
ind: read_slang -D BSW_CHECK_MATCH -D BSW_CHECK_STRENGTHEN -D BSW_SA_ALONE --allow-use-before-declare -I rtl/include -G L2_ROWS=16 -G L2_WAYS=2 --top bsw_l2_sa \
~watch:  rtl/common/bsw_ram_sp_model.v rtl/common/bsw_ram_sp.v rtl/l2/bsw_l2_sa.v \
~watch:  rtl/formal/bsw_formal_l2_sa.sv rtl/formal/bsw_formal_bind_l2_sa.sv
row: read_slang --allow-use-before-declare -I rtl/include -G L2_ROWS=16 -G L2_WAYS=2 --top bsw_l2_sa \
row_reach: read_slang -D BSW_COVER_WATCH --allow-use-before-declare -I rtl/include -G L2_ROWS=16 -G L2_WAYS=2 --top bsw_l2_sa \
watch:   rtl/formal/bsw_formal_ram_watch.sv rtl/common/bsw_ram_sp.v rtl/l2/bsw_l2_sa.v \
watch:   rtl/formal/bsw_formal_l2_sa_row.sv rtl/formal/bsw_formal_bind_l2_sa_row.sv
match: prep -top bsw_l2
reach: prep -top bsw_l2
lemmas: prep -top bsw_l2_sa
ind: prep -top bsw_l2_sa
watch: prep -top bsw_l2_sa
memory_map
opt -fast

[files]
rtl ../rtl
