[options]
mode prove

[engines]
abc pdr

[script]
read_slang --single-unit pls_seq_rid_formal.sv pls_seq_rid.v --top pls_seq_rid_formal
prep -top pls_seq_rid_formal
flatten
techmap t:$shiftx
setundef -anyseq

[files]
../rtl/pls_defs.vh
../rtl/pls_seq_rid.v
pls_seq_rid_formal.sv
