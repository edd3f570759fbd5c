[options]
mode prove

[engines]
abc pdr

[script]
read_slang --unroll-limit=1000000 --single-unit pls_encoder_fold_miter.sv original.v mutant.v --top pls_encoder_fold_miter
prep -top pls_encoder_fold_miter
flatten
setundef -zero -init
opt_clean

[files]
@RTL@/pls_defs.vh
@RTL@/pls_code_table.vh
@ORIGINAL@
@MUTANT@
pls_encoder_fold_miter.sv
