[tasks]
ci
full
deep
single
nest
nested
timed
reach

[options]
ci: mode bmc
ci: depth 14
full: mode bmc
full: depth 60
deep: mode bmc
deep: depth 60
single: mode bmc
single: depth 80
nest: mode bmc
nest: depth 90
nested: mode bmc
nested: depth 60
timed: mode bmc
timed: depth 90
reach: mode cover
reach: depth 60

[engines]
ci: smtbmc yices
full: abc bmc3
deep: smtbmc yices
single: smtbmc yices
nest: smtbmc yices
nested: abc bmc3
timed: abc bmc3
reach: smtbmc yices

[script]
read_verilog -formal rtl/formal/bsw_formal_anyconst.v rtl/formal/bsw_formal_anyseq.v
ci: read_slang -D BSW_CHECK_TOP_ONCE -D BSW_CHECK_TOP_FENCE --allow-use-before-declare --top bsw_top_formal \
full: read_slang -D BSW_CHECK_TOP_ONCE -D BSW_CHECK_TOP_FENCE --allow-use-before-declare --top bsw_top_formal \
deep: read_slang -D BSW_CHECK_TOP_ONCE -D BSW_CHECK_TOP_FENCE -D BSW_ENV_ONE_RESET -D BSW_ENV_READY_WAIT=0 -D BSW_ENV_LAT_READ=0 -D BSW_ENV_LAT_ATOMIC=0 -D BSW_ENV_LAT_PMP=0 --allow-use-before-declare --top bsw_top_formal \
single: read_slang -D BSW_CHECK_TOP_ONCE -D BSW_CHECK_TOP_FENCE -D BSW_ENV_SINGLE -D BSW_ENV_ONE_RESET -D BSW_ENV_READY_WAIT=0 -D BSW_ENV_LAT_READ=0 -D BSW_ENV_LAT_ATOMIC=0 -D BSW_ENV_LAT_PMP=0 --allow-use-before-declare --top bsw_top_formal \
nest: read_slang -D BSW_CHECK_TOP_ONCE -D BSW_CHECK_TOP_FENCE -D BSW_ENV_SINGLE -D BSW_ENV_NESTED_ONLY -D BSW_ENV_ONE_RESET -D BSW_ENV_READY_WAIT=0 -D BSW_ENV_LAT_READ=0 -D BSW_ENV_LAT_ATOMIC=0 -D BSW_ENV_LAT_PMP=0 --allow-use-before-declare --top bsw_top_formal \
nested: read_slang -D BSW_PROBE_NESTED -D BSW_ENV_ONE_RESET -D BSW_ENV_READY_WAIT=0 -D BSW_ENV_LAT_READ=0 -D BSW_ENV_LAT_ATOMIC=0 -D BSW_ENV_LAT_PMP=0 -D BSW_ENV_CORE_STALL=0 --allow-use-before-declare --top bsw_top_formal \
timed: read_slang -D BSW_PROBE_NESTED -D BSW_ENV_SINGLE -D BSW_ENV_NESTED_ONLY -D BSW_PROBE_TIMED -D BSW_ENV_ONE_RESET -D BSW_ENV_READY_WAIT=0 -D BSW_ENV_LAT_READ=0 -D BSW_ENV_LAT_ATOMIC=0 -D BSW_ENV_LAT_PMP=0 -D BSW_ENV_CORE_STALL=0 --allow-use-before-declare --top bsw_top_formal \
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
timed: techmap t:$shiftx t:$shift
timed: opt -fast
timed: setundef -anyseq

[files]
rtl ../rtl
