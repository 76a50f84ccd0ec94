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

set leaf_cells [llength [get_cells -hierarchical -filter "is_hierarchical == 0" *]]
puts "sta: $leaf_cells cells in $::env(STA_TOP), corner $corner"
report_worst max 20
report_worst min 5
report_tns -digits 1
report_wns -digits 1

# Report the worst path through each boundary between units of bsw_top
# Every net between two units ends on a port of the network, the shootdown unit or the registers.
set channels {
  "fence broadcast, shoot to L1s and slices" u_shoot {fb_valid fb_msg}
  "starvation, shoot to L1s" u_shoot {starve}
  "fence acknowledgments, L1s and slices to shoot" u_shoot {l1_ack slice_ack}
  "A/D hold, shoot and slices" u_shoot {ac_hold ac_issued ac_waiting}
  "fence sequence, shoot and network" u_shoot {fence_next_seq miss_aged}
  "stamp age, L1s and slices to shoot" u_shoot {l1_aged slice_aged}
  "misses, L1s to network" u_net {l1_miss_valid l1_miss_msg l1_miss_ready}
  "misses, network to slices" u_net {sl_miss_valid sl_miss_msg sl_miss_ready}
  "fills, slices to network" u_net {sl_fill_valid sl_fill_msg sl_fill_ready}
  "fills, network to L1s" u_net {l1_fill_valid l1_fill_msg}
  "counters, slices and shoot to registers" u_regs {cnt_l2_hit cnt_l2_miss cnt_walk_read cnt_ac_issue cnt_ac_lost
    lat_valid lat_cycles}
  "broadcast enables and spaces, registers to shoot and L1s" u_regs {bcast_en space}
}

# Setup is signed off at the slow corner and hold at the fast one
set channel_kinds [dict get {SS max FF min TT {max min}} $corner]

proc report_channel {name instance ports} {
  global channel_kinds
  set pins {}
  foreach port $ports {
    set found [get_pins -quiet $instance/$port*]
    if {[llength $found] == 0} {
      puts "sta: FAIL no pin $instance/$port"
      exit 1
    }
    lappend pins {*}$found
  }
  foreach kind $channel_kinds {
    set ends [find_timing_paths -through $pins -path_delay $kind -group_path_count 1]
    if {[llength $ends] == 0} {
      puts "sta: unit $kind no constrained path through $name"
      continue
    }
    set path_end [lindex $ends 0]
    puts [format "sta: unit %s slack %.1f ps, %d levels, %s: %s -> %s" $kind [get_property $path_end slack] \
      [logic_levels $path_end] $name [get_full_name [get_property $path_end startpoint]] \
      [get_full_name [get_property $path_end endpoint]]]
  }
}

set top_run [expr {[info exists ::env(STA_UNITS)] && $::env(STA_UNITS) ne ""}]
if {$top_run} {
  foreach {name instance ports} $channels {
    report_channel $name $instance $ports
  }
}

# Check that rst_n reaches no output through logic
set flops [get_lib_cells */DFFASRHQNx1_ASAP7_75t_R]
set_disable_timing -from SETN -to QN $flops
set_disable_timing -from RESETN -to QN $flops
set reset_ends [find_timing_paths -from [get_ports rst_n] -to [all_outputs] -group_path_count 100000 -endpoint_path_count 1 -unconstrained]
puts "sta: rst_n reaches [llength $reset_ends] outputs through logic"
foreach path_end $reset_ends { puts "sta: rst_n -> [get_full_name [get_property $path_end endpoint]]" }

# Report the worst register-to-register path
proc report_register {} {
  set ends [find_timing_paths -from [all_registers -clock_pins] -to [all_registers -data_pins] \
    -path_delay max -group_path_count 1]
  if {[llength $ends] == 0} {
    puts "sta: FAIL no register-to-register path"
    exit 1
  }
  set path_end [lindex $ends 0]
  puts [format "sta: register max slack %.1f ps, %d levels, %s -> %s" [get_property $path_end slack] \
    [logic_levels $path_end] [get_full_name [get_property $path_end startpoint]] \
    [get_full_name [get_property $path_end endpoint]]]
}

# Report every path from an input to an output, the worst of each pair of ports
# This runs after the reset arcs of the flops are disabled, because a path through a flop's reset
# pin is not a path through logic. The flat top of make sta-top skips both reports to save time
# and memory.
proc port_bus {port} {
  return [regsub {\[[0-9]+\]$} [get_full_name $port] ""]
}

proc report_through {kind} {
  set outputs [all_outputs]
  set buses [dict create]
  foreach port [delete_from_list [all_inputs] [get_ports clk]] {
    dict lappend buses [port_bus $port] $port
  }
  if {[dict size $buses] == 0 || [llength $outputs] == 0} {
    puts "sta: FAIL no data input or no output"
    exit 1
  }
  set pairs 0
  dict for {bus ports} $buses {
    set worst [dict create]
    foreach path_end [find_timing_paths -from $ports -to $outputs -path_delay $kind \
      -group_path_count 1000000 -endpoint_path_count 1] {
      set end [port_bus [get_property $path_end endpoint]]
      if {![dict exists $worst $end] ||
          [get_property $path_end slack] < [get_property [dict get $worst $end] slack]} {
        dict set worst $end $path_end
      }
    }
    dict for {end path_end} $worst {
      puts [format "sta: through %s slack %.1f ps, %d levels, %s -> %s (%s -> %s)" $kind \
        [get_property $path_end slack] [logic_levels $path_end] $bus $end \
        [get_full_name [get_property $path_end startpoint]] [get_full_name [get_property $path_end endpoint]]]
      incr pairs
    }
  }
  if {$pairs == 0} {
    puts "sta: through $kind no path from an input to an output in $::env(STA_TOP)"
  }
}

if {!$top_run} {
  report_register
  foreach kind $channel_kinds {
    report_through $kind
  }
}
