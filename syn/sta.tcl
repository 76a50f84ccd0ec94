# Static timing of a synthesized netlist

set platform_dir $::env(PLATFORM_DIR)
set corner [expr {[info exists ::env(STA_CORNER)] ? $::env(STA_CORNER) : "SS"}]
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

# Time data pins only
# The reset net is not buffered before placement, so its recovery and removal arcs are left out.
set sta_recovery_removal_checks_enabled 0

# Count the cells between launch and capture
proc logic_levels {path_end} {
  set start [get_property $path_end startpoint]
  set launch ""
  if {![$start is_top_level_port]} {
    set launch [get_full_name [$start instance]]
  }
  set levels 0
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {![$pin is_top_level_port] && [get_property $pin direction] == "output" &&
        [get_full_name [$pin instance]] != $launch} {
      incr levels
    }
  }
  return $levels
}

# Print the worst paths, one per endpoint
proc report_worst {kind count} {
  set ends [find_timing_paths -path_delay $kind -group_path_count $count -endpoint_path_count 1 \
    -sort_by_slack]
  if {[llength $ends] == 0} {
    puts "sta: $kind no constrained path"
    return
  }
  foreach path_end $ends {
    puts [format "sta: %s slack %.1f ps, %d levels, %s -> %s" $kind [get_property $path_end slack] \
      [logic_levels $path_end] [get_full_name [get_property $path_end startpoint]] \
      [get_full_name [get_property $path_end endpoint]]]
  }
  report_checks -path_delay $kind -group_path_count 1 -fields {fanout} -digits 1
}

puts "sta: [llength [get_cells *]] cells in $::env(STA_TOP), corner $corner"
report_worst max 20
report_worst min 5
report_tns -digits 1
report_wns -digits 1

# Check that rst_n reaches no output through logic
set flops [get_lib_cells */DFFASRHQNx1_ASAP7_75t_R]
set_disable_timing -from SETN -to QN $flops
set_disable_timing -from RESETN -to QN $flops
set reset_ends [find_timing_paths -from [get_ports rst_n] -to [all_outputs] -group_path_count 100000 -endpoint_path_count 1 -unconstrained]
puts "sta: rst_n reaches [llength $reset_ends] outputs through logic"
foreach path_end $reset_ends { puts "sta: rst_n -> [get_full_name [get_property $path_end endpoint]]" }
