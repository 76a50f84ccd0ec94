[tasks]
fence
stale
once
fill
install
bound
answer
reach
answer_reach
bound_reach

[options]
fence: mode prove
stale: mode prove
stale: depth 3
once: mode prove
once: depth 4
fill: mode prove
fill: depth 3
install: mode prove
install: depth 3
bound: mode bmc
answer: mode prove
answer: depth 12
bound: depth 18
reach: mode cover
reach: depth 16
answer_reach: mode cover
# No fill comes within 6 cycles of its miss, so the watched fill arrives at step 12 at the
# earliest and six fills taken first are reached at step 22.
answer_reach: depth 24
bound_reach: mode cover
bound_reach: depth 18

[engines]
fence: abc pdr
stale: smtbmc bitwuzla
once: smtbmc bitwuzla
fill: smtbmc bitwuzla
install: smtbmc bitwuzla
bound: abc bmc3
answer: smtbmc bitwuzla
reach: smtbmc yices
answer_reach: smtbmc yices
bound_reach: smtbmc yices

[script]
read_verilog -formal bsw_formal_anyconst.v
fence: read_slang -D BSW_ASSUME_L1_SIDE -D BSW_CHECK_FENCE --allow-use-before-declare -I . -G ENTRIES=4 -G NUM_SLICES=2 --top bsw_l1 \
once: read_slang -D BSW_CHECK_MISS_LEMMA -D BSW_CHECK_ONCE -D BSW_CHECK_LEMMA -D BSW_CHECK_REQ_LEMMA --allow-use-before-declare -I . -G ENTRIES=4 -G NUM_SLICES=2 --top bsw_l1 \
fill: read_slang -D BSW_CHECK_MISS_LEMMA -D BSW_CHECK_FILL -D BSW_CHECK_FILL_LEMMA -D BSW_CHECK_LEMMA -D BSW_CHECK_REQ_LEMMA --allow-use-before-declare -I . -G ENTRIES=4 -G NUM_SLICES=2 --top bsw_l1 \
install: read_slang -D BSW_CHECK_MISS_LEMMA -D BSW_CHECK_INSTALL -D BSW_CHECK_INSTALL_LEMMA -D BSW_CHECK_FILL_LEMMA -D BSW_CHECK_LEMMA -D BSW_CHECK_REQ_LEMMA --allow-use-before-declare -I . -G ENTRIES=4 -G NUM_SLICES=2 --top bsw_l1 \
bound: read_slang -D BSW_CHECK_BOUND -D BSW_FORMAL_ANSWER_BOUND=12 -D BSW_FORMAL_STALL_LIMIT=0 --allow-use-before-declare -I . -G ENTRIES=4 -G NUM_SLICES=2 --top bsw_l1 \
answer: read_slang -D BSW_CHECK_MISS_LEMMA -D BSW_CHECK_ANSWER -D BSW_CHECK_ANSWER_LEMMA -D BSW_CHECK_LEMMA -D BSW_CHECK_REQ_LEMMA --allow-use-before-declare -I . -G ENTRIES=4 -G NUM_SLICES=2 --top bsw_l1 \
stale: read_slang -D BSW_CHECK_MISS_LEMMA -D BSW_CHECK_STALE -D BSW_CHECK_LEMMA --allow-use-before-declare -I . -G ENTRIES=4 -G NUM_SLICES=2 --top bsw_l1 \
reach: read_slang -D BSW_COVER_L1 --allow-use-before-declare -I . -G ENTRIES=4 -G NUM_SLICES=2 --top bsw_l1 \
answer_reach: read_slang -D BSW_CHECK_ANSWER -D BSW_COVER_ANSWER --allow-use-before-declare -I . -G ENTRIES=4 -G NUM_SLICES=2 --top bsw_l1 \
bound_reach: read_slang -D BSW_CHECK_BOUND -D BSW_COVER_BOUND -D BSW_FORMAL_ANSWER_BOUND=12 -D BSW_FORMAL_STALL_LIMIT=0 --allow-use-before-declare -I . -G ENTRIES=4 -G NUM_SLICES=2 --top bsw_l1 \
  bsw_fifo.v bsw_chk.v bsw_l1_cover.v bsw_l1_seq_place.v bsw_l1_array.v bsw_l1_fence.v bsw_l1_slots.v bsw_l1.v \
  bsw_contract_l1.sv bsw_contract_fence.sv bsw_formal_l1.sv bsw_formal_bind_l1.sv
prep -top bsw_l1
memory_map
opt -fast

[files]
../rtl/include/bsw_defs.vh
../rtl/include/bsw_l1.vh
../rtl/common/bsw_fifo.v
../rtl/chk/bsw_chk.v
../rtl/l1/bsw_l1_cover.v
../rtl/l1/bsw_l1_seq_place.v
../rtl/l1/bsw_l1_array.v
../rtl/l1/bsw_l1_fence.v
../rtl/l1/bsw_l1_slots.v
../rtl/l1/bsw_l1.v
../rtl/formal/bsw_formal_anyconst.v
../rtl/sva/bsw_contract_l1.sv
../rtl/sva/bsw_contract_fence.sv
../rtl/formal/bsw_formal_l1.sv
../rtl/formal/bsw_formal_bind_l1.sv
