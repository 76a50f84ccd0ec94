[tasks]
once
aged
exact
bound
wide
bound_wide

[options]
once: mode prove
once: depth 3
aged: mode prove
aged: depth 3
exact: mode prove
exact: depth 4
bound: mode prove
bound: depth 6
wide: mode bmc
wide: depth 5
bound_wide: mode bmc
bound_wide: depth 5

[engines]
smtbmc bitwuzla

[script]
read_verilog -formal bsw_formal_anyconst.v bsw_formal_anyseq.v
once: read_slang -D BSW_SEQ_NARROW -D BSW_CHECK_ONCE -D BSW_CHECK_LEMMA --allow-use-before-declare -I . -G NUM_L1=2 -G NUM_SLICES=2 --top bsw_net \
aged: read_slang -D BSW_SEQ_NARROW -D BSW_CHECK_AGED -D BSW_CHECK_LEMMA --allow-use-before-declare -I . -G NUM_L1=2 -G NUM_SLICES=2 --top bsw_net \
exact: read_slang -D BSW_SEQ_NARROW -D BSW_CHECK_AGED_EXACT -D BSW_CHECK_LEMMA --allow-use-before-declare -I . -G NUM_L1=2 -G NUM_SLICES=2 --top bsw_net \
bound: read_slang -D BSW_SEQ_NARROW -D BSW_CHECK_BOUND -D BSW_CHECK_LEMMA --allow-use-before-declare -I . -G NUM_L1=2 -G NUM_SLICES=2 --top bsw_net \
wide: read_slang -D BSW_CHECK_ONCE -D BSW_CHECK_AGED -D BSW_CHECK_AGED_EXACT -D BSW_CHECK_LEMMA --allow-use-before-declare -I . -G NUM_L1=2 -G NUM_SLICES=2 --top bsw_net \
bound_wide: read_slang -D BSW_CHECK_BOUND -D BSW_CHECK_LEMMA --allow-use-before-declare -I . -G NUM_L1=2 -G NUM_SLICES=2 --top bsw_net \
  bsw_rr_arb.v bsw_net.v bsw_contract_l1.sv bsw_contract_slice.sv bsw_contract_count.sv bsw_formal_net.sv bsw_formal_bind_net.sv
prep -top bsw_net
memory_map
opt -fast

[files]
../rtl/include/bsw_defs.vh
../rtl/include/bsw_l1.vh
../rtl/common/bsw_rr_arb.v
../rtl/net/bsw_net.v
../rtl/sva/bsw_contract_l1.sv
../rtl/sva/bsw_contract_slice.sv
../rtl/sva/bsw_contract_count.sv
../rtl/formal/bsw_formal_anyconst.v
../rtl/formal/bsw_formal_anyseq.v
../rtl/formal/bsw_formal_net.sv
../rtl/formal/bsw_formal_bind_net.sv
