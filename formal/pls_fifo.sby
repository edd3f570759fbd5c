[tasks]
depth3
depth4

[options]
mode prove

[engines]
abc pdr

[script]
depth3: read_slang --single-unit pls_ram_1r1w.v pls_fifo.v pls_fifo_formal.sv --top pls_fifo_formal -G DEPTH=3 -G ADDR_W=2
depth4: read_slang --single-unit pls_ram_1r1w.v pls_fifo.v pls_fifo_formal.sv --top pls_fifo_formal -G DEPTH=4 -G ADDR_W=2
prep -top pls_fifo_formal

[files]
../rtl/pls_ram_1r1w.v
../rtl/pls_fifo.v
pls_fifo_formal.sv
