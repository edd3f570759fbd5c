[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang --single-unit pls_seq_wait_formal.sv pls_ram_1r1w.v pls_seq_fifo.v pls_seq_wait.v --top pls_seq_wait_formal
prep -top pls_seq_wait_formal

[files]
../rtl/pls_defs.vh
../rtl/pls_ram_1r1w.v
../rtl/pls_seq_fifo.v
../rtl/pls_seq_wait.v
pls_seq_wait_formal.sv
