# Corner and routing report

# Write the worst slack of each corner, because the flow's own report takes the worst over both
set report_file $::env(REPORTS_DIR)/6_corners.rpt
set report [open $report_file w]
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set slack [sta::worst_slack -corner $corner -$delay]
    puts $report [format "worst slack %s %s %.2f" $delay $corner $slack]
  }
}

# Count signal nets that connect two or more pins and have no routed wire
set signal_nets 0
set unrouted_nets 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] ne "SIGNAL" } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr signal_nets
  if { [$net getWire] eq "NULL" } {
    incr unrouted_nets
  }
}
puts $report "signal nets $signal_nets"
puts $report "unrouted nets $unrouted_nets"
close $report
puts "Corner report written to $report_file"
