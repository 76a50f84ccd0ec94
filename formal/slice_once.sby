[tasks]
mem

[options]
mem: mode prove
mem: depth 2

[engines]
mem: smtbmc yices

[script]
mem: read_slang --allow-use-before-declare -I rtl/include -G NUM_WALK=1 --top bsw_mem \
mem:   rtl/common/bsw_rr_arb.v rtl/mem/bsw_mem.v rtl/sva/bsw_contract_mem.sv \
mem:   rtl/formal/bsw_formal_slice_mem.sv rtl/formal/bsw_formal_bind_slice_mem.sv
mem: prep -top bsw_mem
memory_map
opt -fast

[files]
rtl ../rtl
