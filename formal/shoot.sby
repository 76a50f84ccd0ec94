[tasks]
fence
reach
harts
harts_reach
msg

[options]
fence: mode prove
fence: depth 4
reach: mode cover
reach: depth 24
harts: mode prove
harts: depth 4
harts_reach: mode cover
harts_reach: depth 24
msg: mode prove
msg: depth 4

[engines]
fence: smtbmc yices
reach: smtbmc yices
harts: smtbmc bitwuzla
harts_reach: smtbmc yices
msg: smtbmc bitwuzla

[script]
read_verilog -formal bsw_formal_anyconst.v
fence: read_slang --allow-use-before-declare -I . -G NUM_HARTS=1 -G NUM_SLICES=2 --top bsw_shoot \
reach: read_slang --allow-use-before-declare -I . -G NUM_HARTS=1 -G NUM_SLICES=2 --top bsw_shoot \
harts: read_slang --allow-use-before-declare -I . -G NUM_HARTS=2 -G NUM_SLICES=2 --top bsw_shoot \
msg: read_slang -D BSW_CHECK_MSG --allow-use-before-declare -I . -G NUM_HARTS=2 -G NUM_SLICES=2 --top bsw_shoot \
harts_reach: read_slang --allow-use-before-declare -I . -G NUM_HARTS=2 -G NUM_SLICES=2 --top bsw_shoot \
  bsw_fifo.v bsw_rr_arb.v bsw_shoot.v bsw_contract_fence.sv bsw_contract_count.sv bsw_formal_twin_shoot.sv bsw_formal_shoot.sv bsw_formal_bind_shoot.sv
prep -top bsw_shoot
memory_map
techmap t:$shiftx
setundef -anyseq
opt -fast

[files]
../rtl/include/bsw_defs.vh
../rtl/common/bsw_fifo.v
../rtl/common/bsw_rr_arb.v
../rtl/shoot/bsw_shoot.v
../rtl/sva/bsw_contract_fence.sv
../rtl/sva/bsw_contract_count.sv
../rtl/sva/bsw_formal_twin_shoot.sv
../rtl/formal/bsw_formal_anyconst.v
../rtl/formal/bsw_formal_shoot.sv
../rtl/formal/bsw_formal_bind_shoot.sv
