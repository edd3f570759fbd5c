# ASAP7 time unit is the picosecond
set clock_period 2220
set input_max 600
set input_min 50
set output_max 600
set output_min 50

create_clock -name clk -period $clock_period [get_ports clk]

# PORT DELAYS
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# The reset register drives every control register and RAM enable and has no buffer tree
# until placement repairs its fan-out. Its fan-out is left out of timing until then, and the
# clock tree step's hook (pls_ldpc_reset.tcl) times it from there to sign-off. The path from
# the rst_n port to the reset register is timed throughout.
set_false_path -from [get_cells rst_n_reg*]
