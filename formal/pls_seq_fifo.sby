[tasks]
depth2
depth4

[options]
mode prove

[engines]
abc pdr

[script]
depth2: read_slang --single-unit pls_defs.vh pls_ram_1r1w.v pls_seq_fifo.v pls_seq_fifo_formal.sv --top pls_seq_fifo_formal -G DEPTH=2 -G ADDR_W=1
depth4: read_slang --single-unit pls_defs.vh pls_ram_1r1w.v pls_seq_fifo.v pls_seq_fifo_formal.sv --top pls_seq_fifo_formal -G DEPTH=4 -G ADDR_W=2
prep -top pls_seq_fifo_formal

[files]
../rtl/pls_defs.vh
../rtl/pls_ram_1r1w.v
../rtl/pls_seq_fifo.v
pls_seq_fifo_formal.sv
