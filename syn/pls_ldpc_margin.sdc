# The synthesis constraints with the clock shortened by the 110 ps of margin that we aim at
set clock_period 2110
source syn/pls_ldpc_synth.sdc
