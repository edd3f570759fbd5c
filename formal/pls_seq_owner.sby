[options]
mode prove

[engines]
# Signal correspondence first merges the registers that the harness and the units hold twice,
# and the properties are proved as one output.
abc dc2; scorr; dc2; orpos; pdr

[script]
read_slang --single-unit pls_seq_owner_formal.sv pls_seq_rid.v pls_seq_slots.v --top pls_seq_owner_formal
prep -top pls_seq_owner_formal
# Out-of-range part selects give x bits, which are made free inputs, so the proof covers any value.
flatten
techmap t:$shiftx
setundef -anyseq

[files]
../rtl/pls_defs.vh
../rtl/pls_seq_rid.v
../rtl/pls_seq_slots.v
pls_seq_owner_formal.sv
