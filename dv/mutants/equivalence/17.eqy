# Row 17, shoot_stamp_q reset value

[gold]
read_verilog -I gold/rtl/include gold/rtl/common/bsw_fifo.v gold/rtl/common/bsw_rr_arb.v gold/rtl/shoot/bsw_shoot.v
prep -top bsw_shoot
flatten

[gate]
read_verilog -I gate/rtl/include gate/rtl/common/bsw_fifo.v gate/rtl/common/bsw_rr_arb.v gate/rtl/shoot/bsw_shoot.v
prep -top bsw_shoot
flatten

# Cut only at input ports and registers, and leave the hart table unmatched
# together with the live bits that guard its read. The nomatch lines must come
# first, because the register pattern would otherwise claim them.
[match bsw_shoot]
nodefault
gold-nomatch shoot_stamp_q
gold-nomatch shoot_retire
gold-nomatch shoot_complete_s0
gold-nomatch shoot_live_q
gold-match /clk|rst_n|fence_.*|bcast_en|starve|fb_.*|l1_ack|slice_ack|lat_.*|ac_.*|miss_aged|l1_aged|slice_aged|aged_hold/
gold-match /.*_q|.*fifo_.*|.*arb_mask/

# Join the per-bit output partitions, since sby starts once per partition
[partition bsw_shoot]
merge fb_msg fb_valid
merge lat_cycles lat_valid
merge fence_ready fence_done
merge fence_next_seq ac_hold

# Use PDR, which finds the live-implies-written invariant. The sat strategy is
# left out because it passes non-equivalent sequential partitions.
[strategy pdr]
use sby
engine abc pdr
