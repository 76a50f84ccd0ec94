[tasks]
match

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D BSW_CHECK_MATCH --allow-use-before-declare -I . -G ENTRIES=4 --top bsw_l1_array \
  bsw_l1_array.v bsw_formal_l1_array.sv bsw_formal_bind_l1_array.sv
prep -top bsw_l1_array
memory_map
opt -fast

[files]
../rtl/include/bsw_defs.vh
../rtl/include/bsw_l1.vh
../rtl/l1/bsw_l1_array.v
../rtl/formal/bsw_formal_l1_array.sv
../rtl/formal/bsw_formal_bind_l1_array.sv
