# Timing constraints of both builds, times in ps

set clock_period 2573
set clock_uncertainty 30

# Neighbors launch and capture on clk, so ports get a share of the period
set input_delay_max [expr {0.25 * $clock_period}]
set input_delay_min 20
set output_delay_max [expr {0.25 * $clock_period}]
set output_delay_min 0

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty $clock_uncertainty [get_clocks clk]

set data_inputs [all_inputs -no_clocks]

set_input_delay -clock clk -max $input_delay_max $data_inputs
set_input_delay -clock clk -min $input_delay_min $data_inputs
set_output_delay -clock clk -max $output_delay_max [all_outputs]
set_output_delay -clock clk -min $output_delay_min [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 [all_outputs]

# Reset untimed before placement
# The synchronized reset reaches every control flop and has no buffer tree
# until layout builds one, so only data pins are timed here. The layout steps
# must drop the exception on the asynchronous pins once that tree exists.
set_false_path -from [get_ports rst_n]
set_false_path -to [all_registers -async_pins]
