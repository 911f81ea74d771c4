# Timing constraints of one unit on its own at 80 MHz.
# Every unit drives its outputs from registers and reads its inputs from a registered neighbor, so a
# unit that meets these alone also meets them inside lmk_top.

set clock_period 12.5
create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 0.25 [get_clocks clk]

# INPUTS
# A registered neighbor's clock to output and the route across the core come to at most 2 ns.
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set_input_delay -clock clk -max 2.0 $data_inputs
set_input_delay -clock clk -min 0.5 $data_inputs

# OUTPUTS
# An output leaves its register with no logic behind it, so its path gets 1.75 ns less uncertainty.
# The rest of the cycle belongs to the neighbor's input path.
set_output_delay -clock clk -max 10.5 [all_outputs]
set_output_delay -clock clk -min 0.5 [all_outputs]

# RESET AND EVENT INPUTS
# rst_ni is the top's synchronized reset, released on clk_i, so its release is timed as a recovery
# check at every flop and as a removal check on the hold side. The event pins pass synchronizers in
# the unit, so only their delays for hold are checked.
set_false_path -setup -from [get_ports {event_i[*]}]

set_load 0.02 [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_2 $data_inputs
