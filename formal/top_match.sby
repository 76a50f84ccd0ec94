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
sa_reach: depth 40

[engines]
smtbmc yices

[script]
read_verilog -formal rtl/formal/bsw_formal_anyconst.v
match: read_slang -D BSW_FORMAL_TOP -D BSW_CHECK_MATCH -D BSW_CHECK_STRENGTHEN --allow-use-before-declare --top bsw_top_formal \
match: -f rtl/bsw_formal.f rtl/formal/bsw_formal_l1_array.sv rtl/formal/bsw_formal_bind_l1_array.sv \
match: rtl/formal/bsw_formal_l2_cam.sv rtl/formal/bsw_formal_bind_l2_cam.sv \
match: rtl/formal/bsw_formal_pwc_node.sv rtl/formal/bsw_formal_bind_pwc_node.sv \
match: rtl/formal/bsw_formal_pwc_leaf.sv rtl/formal/bsw_formal_bind_pwc_leaf.sv \
match: rtl/formal/bsw_formal_l2_pipe.sv rtl/formal/bsw_formal_bind_l2_pipe.sv
sa: read_slang -D BSW_FORMAL_TOP -D BSW_CHECK_MATCH --allow-use-before-declare --top bsw_top_formal \
sa_full: read_slang -D BSW_FORMAL_TOP -D BSW_CHECK_MATCH -D BSW_CHECK_ALL_PAIRS --allow-use-before-declare --top bsw_top_formal \
sa_reach: read_slang -D BSW_FORMAL_TOP -D BSW_COVER_FILL --allow-use-before-declare --top bsw_top_formal \
sa: -f rtl/bsw_formal.f rtl/formal/bsw_formal_l2_sa.sv rtl/formal/bsw_formal_bind_l2_sa.sv
sa_full: -f rtl/bsw_formal.f rtl/formal/bsw_formal_l2_sa.sv rtl/formal/bsw_formal_bind_l2_sa.sv
sa_reach: -f rtl/bsw_formal.f rtl/formal/bsw_formal_l2_sa.sv rtl/formal/bsw_formal_bind_l2_sa.sv
prep -top bsw_top_formal
memory_map
opt -fast

[files]
rtl ../rtl
