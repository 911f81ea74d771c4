# Constraints of one unit laid out on its own, at 80 MHz, with both delays on every port.

set clock_period 12.5
create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 0.25 [get_clocks clk]

# INPUTS
# Every input comes from a register of the top or of a neighbor, with the route across the core.
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set_input_delay -clock clk -max 2.0 $data_inputs
set_input_delay -clock clk -min 0.5 $data_inputs

# OUTPUTS
# Every output leaves a register, and the rest of the cycle belongs to the reader. The budget is
# 1 ns shorter than in synthesis, because the unit's own clock tree delays its outputs while the
# ideal clock of the reader does not.
set_output_delay -clock clk -max 9.5 [all_outputs]
set_output_delay -clock clk -min 0.5 [all_outputs]

# RESET AND EVENT INPUTS
# rst_ni is the top's synchronized reset, released on clk_i, so its release is timed as a recovery
# check at every flop and as a removal check on the hold side. The time base's event pins pass
# synchronizers in the unit, so only their hold is checked.
set event_inputs [get_ports -quiet {event_i[*]}]
if {[llength $event_inputs] > 0} {
  set_false_path -setup -from $event_inputs
}

set_load 0.02 [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_2 $data_inputs
