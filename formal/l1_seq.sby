[tasks]
place
place_narrow

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
place: read_slang --allow-use-before-declare -I . --top bsw_formal_l1_seq \
place_narrow: read_slang -D BSW_SEQ_NARROW --allow-use-before-declare -I . --top bsw_formal_l1_seq \
  bsw_l1_seq_place.v bsw_formal_l1_seq.sv
prep -top bsw_formal_l1_seq

[files]
../rtl/include/bsw_defs.vh
../rtl/include/bsw_l1.vh
../rtl/l1/bsw_l1_seq_place.v
../rtl/formal/bsw_formal_l1_seq.sv
