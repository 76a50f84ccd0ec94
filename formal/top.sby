[tasks]
ci
full
reach

[options]
ci: mode bmc
ci: depth 12
full: mode bmc
full: depth 40
reach: mode cover
reach: depth 60

[engines]
smtbmc yices

[script]
read_verilog -formal rtl/formal/bsw_formal_anyconst.v rtl/formal/bsw_formal_anyseq.v
ci: read_slang -D BSW_CHECK_TOP_ONCE -D BSW_CHECK_TOP_FENCE --allow-use-before-declare --top bsw_top_formal \
full: read_slang -D BSW_CHECK_TOP_ONCE -D BSW_CHECK_TOP_FENCE --allow-use-before-declare --top bsw_top_formal \
reach: read_slang -D BSW_COVER_TOP -D BSW_CHECK_TOP_FENCE --allow-use-before-declare --top bsw_top_formal \
  -f rtl/bsw_formal.f rtl/formal/bsw_formal_top_env.sv rtl/formal/bsw_formal_bind_top.sv
prep -top bsw_top_formal
memory_map
opt -fast

[files]
rtl ../rtl
