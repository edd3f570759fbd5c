[tasks]
cols2
cols4

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
cols2: read_slang -D PLS_FORMAL_INFO_COLS=2 --single-unit pls_release_formal.sv pls_release_abstract_check.v pls_release_out.v pls_release.v --top pls_release_formal
cols4: read_slang -D PLS_FORMAL_INFO_COLS=4 --single-unit pls_release_formal.sv pls_release_abstract_check.v pls_release_out.v pls_release.v --top pls_release_formal
prep -top pls_release_formal

[files]
../rtl/pls_defs.vh
../rtl/pls_release_out.v
../rtl/pls_release.v
pls_release_abstract_check.v
pls_release_formal.sv
