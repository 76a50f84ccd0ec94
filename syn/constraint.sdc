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

# Constrain every input but the clock
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max $input_max -clock core_clock $data_inputs
set_input_delay -min $input_min -clock core_clock $data_inputs

# Constrain every output
set_output_delay -max $output_max -clock core_clock [all_outputs]
set_output_delay -min $output_min -clock core_clock [all_outputs]
