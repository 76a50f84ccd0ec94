# Bandsaw-TLB timing constraints

# Clock shared with the cores, 600 MHz (ASAP7 time unit is ps)
set clk_period 1667
create_clock -name core_clock -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks core_clock]

# Port budgets as fractions of the period
# Every port of a unit faces a flop or a short wire in its neighbour, so 30 % of the period is left
# outside for the far side's logic and routing. The minimum input delay is one flop's clock-to-q
# (about 50 ps at the fast corner), and the minimum output delay is 0 because the receiving flop's
# hold time is charged to the receiving unit.
set input_max [expr {0.30 * $clk_period}]
set input_min [expr {0.03 * $clk_period}]
set output_max [expr {0.30 * $clk_period}]
set output_min 0

# Reference the port delays to the clock of one of the unit's own flops
# In the assembled block the flop on the far side of a port hangs on the same clock tree, so after
# clock tree synthesis a port is timed from the insertion delay that a flop of this unit sees at each
# corner, not from the ideal edge. Before the tree is built the reference pin sees the ideal edge.
# The first flop by name is taken, and a RAM macro is never the reference.
proc bsw_port_reference {} {
  foreach name [lsort [lmap pin [all_registers -edge_triggered -clock_pins] {get_full_name $pin}]] {
    set cell [get_cells -of_objects [get_pins $name]]
    if {![string match "fakeram*" [get_property $cell ref_name]]} {
      return [get_pins $name]
    }
  }
  error "constraint: no flop to reference the port delays to"
}
set port_reference [bsw_port_reference]

# Constrain every input but the clock
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max $input_max -clock core_clock -reference_pin $port_reference $data_inputs
set_input_delay -min $input_min -clock core_clock -reference_pin $port_reference $data_inputs

# Constrain every output
set_output_delay -max $output_max -clock core_clock -reference_pin $port_reference [all_outputs]
set_output_delay -min $output_min -clock core_clock -reference_pin $port_reference [all_outputs]
