# Constraints of a unit laid out on its own, at 80 MHz.

set clk_period 12.5
create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty 0.25 [get_clocks clk]

# INPUTS
# Every input comes from a register of the top or of a neighbor, with the route across the core.
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set_input_delay -clock clk -max 2.0 $data_inputs
set_input_delay -clock clk -min 0.5 $data_inputs

# OUTPUTS
# Every output leaves a register, and the rest of the cycle belongs to the reader.
set_output_delay -clock clk -max 9.5 [all_outputs]
set_output_delay -clock clk -min 0.5 [all_outputs]

# RESET
set_false_path -setup -from [get_ports rst_ni]

set_load 0.02 [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_2 $data_inputs
