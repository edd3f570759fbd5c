# ASAP7 time unit is the picosecond. The file that sources this one sets clock_period.
set input_max 600
set input_min 50
set output_max 600
set output_min 50

create_clock -name clk -period $clock_period [get_ports clk]

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]
