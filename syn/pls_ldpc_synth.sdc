# The margin constraints set a shorter period before they source this file.
if {![info exists clock_period]} {
  set clock_period 2220
}
source syn/pls_ldpc.sdc

# The reset register drives every control register and RAM enable, and its output has no
# buffer tree before placement. Its fan-out estimate would hide every real path, so synthesis
# times data pins only and the layout times the buffered reset. The path from the rst_n port to
# the reset register stays timed.
set_false_path -from [get_cells rst_n_reg*]
