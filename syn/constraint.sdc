# Timing constraints of sp_node

current_design sp_node

# One clock at 450 MHz, in picoseconds
set clock_period 2222
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Port budgets, as a share of the period taken outside the block
set input_max [expr {$clock_period * 0.40}]
set input_min [expr {$clock_period * 0.02}]
set output_max [expr {$clock_period * 0.40}]
set output_min [expr {$clock_period * 0.02}]

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

set_load 2 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
