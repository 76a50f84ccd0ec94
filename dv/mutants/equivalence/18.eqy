# Row 18, eng_g_table reset value

# Elaborate without opt_merge, which would share the state decode of the case
# statement with output ports and cut the state machine apart
[gold]
read_verilog -I gold/rtl/include gold/rtl/chk/bsw_chk.v gold/rtl/walk/bsw_walk_pte.v gold/rtl/walk/bsw_walk_cover.v gold/rtl/walk/bsw_walk_ad.v gold/rtl/walk/bsw_walk_req.v gold/rtl/walk/bsw_walk_step.v gold/rtl/walk/bsw_walk_engine.v
hierarchy -top bsw_walk_engine
proc
flatten
opt_clean

[gate]
read_verilog -I gate/rtl/include gate/rtl/chk/bsw_chk.v gate/rtl/walk/bsw_walk_pte.v gate/rtl/walk/bsw_walk_cover.v gate/rtl/walk/bsw_walk_ad.v gate/rtl/walk/bsw_walk_req.v gate/rtl/walk/bsw_walk_step.v gate/rtl/walk/bsw_walk_engine.v
hierarchy -top bsw_walk_engine
proc
flatten
opt_clean

# Cut at the ports, the named engine signals, the step sequencer registers
# that the engine does not see and the A/D sequencer registers, and leave the
# G-stage table pointer unmatched. The nomatch line must come first, because
# the name patterns would otherwise claim it.
[match bsw_walk_engine]
nodefault
gold-nomatch u_step.eng_g_table
gold-match /clk|rst_n|sf_.*|eng_.*/
gold-match /u_step\.eng_(state|vs_table|target_page|target_offset|bypass|gl_.*|vs_pte|vs_addr|vs_pbmt|inst_.*|g_looked)/
gold-match /u_ad\.ad_(state|set_d|fault|same)/

# Keep the state register with the PTE address it steers, so the proof sees
# that the pointer is read only after a walk has started and loaded it
[partition bsw_walk_engine]
merge eng_pte_addr u_step.eng_state

# Join the per-bit output partitions, since sby starts once per partition
merge eng_rsp_msg eng_rsp_valid
merge eng_glookup_key eng_gkey
merge eng_read_pte eng_read_set_d
merge eng_key eng_idle
merge eng_read_addr eng_read_valid
merge eng_install_ppn eng_install_valid
merge eng_install_key eng_install_kind

# Join the per-bit partitions of the wide engine registers as well, because a
# loaded machine spends most of the proof starting one sby run per bit
merge eng_g_rec_page eng_g_rec_valid
merge eng_g_rec_size eng_g_rec_valid
merge eng_pte eng_pte_error
merge eng_gpa eng_cause
merge eng_ppn eng_size
merge eng_s1_root eng_s1_mode
merge eng_s2_root eng_s2_mode
merge eng_vpn eng_vmid
merge eng_asid eng_vmid
merge eng_target_vpn u_step.eng_target_page

# Try k-induction first, because PDR stalls on the wide fence-compare cone.
# The sat strategy is left out because it passes non-equivalent sequential
# partitions.
[strategy induction]
use sby
depth 2
engine smtbmc yices
timeout 20

# Find the busy-implies-loaded invariant that induction misses
[strategy pdr]
use sby
engine abc pdr
timeout 60
