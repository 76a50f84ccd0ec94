# Timing model of a synthesized unit

set platform_dir $::env(PLATFORM_DIR)
set corner $::env(STA_CORNER)
set lib_dir $platform_dir/lib/NLDM

# Read the corner's libraries and the RAM macros
foreach group {AO INVBUF OA SIMPLE} {
  foreach lib [glob $lib_dir/asap7sc7p5t_${group}_RVT_${corner}_nldm_*.lib*] {
    read_liberty $lib
  }
}
read_liberty [lindex [glob $lib_dir/asap7sc7p5t_SEQ_RVT_${corner}_nldm_*.lib] 0]
foreach macro $::env(SYN_MACROS) {
  read_liberty $lib_dir/$macro.lib
}

read_verilog $::env(STA_NETLIST)
link_design $::env(STA_TOP)
read_sdc $::env(STA_SDC)

# Keep the clock alone
# The port budgets and the uncertainty belong to the top, which applies them
# once to each path between units, so the model is written without them.
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
unset_input_delay $data_inputs
unset_output_delay [all_outputs]
set_clock_uncertainty 0 [get_clocks core_clock]
set sta_recovery_removal_checks_enabled 0

write_timing_model -library_name $::env(STA_MODEL_CELL)_$corner -cell_name $::env(STA_MODEL_CELL) \
  $::env(STA_MODEL)
puts "sta: model of $::env(STA_TOP) as $::env(STA_MODEL_CELL), corner $corner, in $::env(STA_MODEL)"
