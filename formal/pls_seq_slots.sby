[options]
mode prove

[engines]
abc pdr

[script]
read_slang --single-unit pls_defs.vh pls_seq_slots.v pls_seq_slots_formal.sv --top pls_seq_slots_formal
prep -top pls_seq_slots_formal

[files]
../rtl/pls_defs.vh
../rtl/pls_seq_slots.v
pls_seq_slots_formal.sv
