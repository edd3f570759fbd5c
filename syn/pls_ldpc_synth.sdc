source syn/pls_ldpc.sdc

# The synchronous reset reaches every control register and RAM enable, and it has no buffer
# tree before placement. Its fan-out estimate would hide every real path, so synthesis times
# data pins only and the layout times the buffered reset.
set_false_path -from [get_ports rst_n]
