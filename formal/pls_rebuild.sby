[options]
mode prove
depth 14

[engines]
smtbmc yices

[script]
read_slang --single-unit pls_rebuild_formal.sv pls_ram_1r1w.v pls_fifo.v pls_rebuild.v --top pls_rebuild_formal
prep -top pls_rebuild_formal

[files]
../rtl/pls_defs.vh
../rtl/pls_ram_1r1w.v
../rtl/pls_fifo.v
../rtl/pls_rebuild.v
pls_rebuild_formal.sv
