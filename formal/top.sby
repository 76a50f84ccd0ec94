[tasks]
ci
full
nested
reach

[options]
ci: mode bmc
ci: depth 12
full: mode bmc
full: depth 60
nested: mode bmc
nested: depth 60
reach: mode cover
reach: depth 60

[engines]
ci: smtbmc yices
full: abc bmc3
nested: abc bmc3
reach: smtbmc yices

[script]
read_verilog -formal rtl/formal/bsw_formal_anyconst.v rtl/formal/bsw_formal_anyseq.v
ci: read_slang -D BSW_CHECK_TOP_ONCE -D BSW_CHECK_TOP_FENCE --allow-use-before-declare --top bsw_top_formal \
full: read_slang -D BSW_CHECK_TOP_ONCE -D BSW_CHECK_TOP_FENCE --allow-use-before-declare --top bsw_top_formal \
nested: read_slang -D BSW_PROBE_NESTED --allow-use-before-declare --top bsw_top_formal \
reach: read_slang -D BSW_COVER_TOP -D BSW_CHECK_TOP_FENCE --allow-use-before-declare --top bsw_top_formal \
  -f rtl/bsw_formal.f rtl/formal/bsw_formal_top_env.sv rtl/formal/bsw_formal_bind_top.sv
prep -top bsw_top_formal
memory_map
opt -fast
full: techmap t:$shiftx t:$shift
full: opt -fast
full: setundef -anyseq
nested: techmap t:$shiftx t:$shift
nested: opt -fast
nested: setundef -anyseq

[files]
rtl ../rtl
