# Keelung-UF timing constraints, ASAP7 (times in ps, loads in fF)

set clock_period 1739.0

create_clock -name clk -period $clock_period [get_ports clk]

# Jitter and skew ahead of the clock tree
set_clock_uncertainty 50.0 [get_clocks clk]

# Every port but the clock, the synchronous reset and the scan enable included
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set data_outputs [all_outputs]

# Port budgets
# A neighbour register launches into each input and captures each output, so
# we give the far side a fifth of the period and keep the rest for our logic.
set_input_delay -clock clk -max [expr {0.2 * $clock_period}] $data_inputs
set_input_delay -clock clk -min 40.0 $data_inputs
set_output_delay -clock clk -max [expr {0.2 * $clock_period}] $data_outputs
set_output_delay -clock clk -min -20.0 $data_outputs

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.0 $data_outputs

# No false paths, multicycle paths or other exceptions
