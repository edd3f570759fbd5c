[tasks]
queue
order
progress
slot
result

[options]
mode prove
~result: depth 6

[engines]
~result: smtbmc bitwuzla
result: abc pdr

[script]
queue: read_slang --single-unit -D PROVE_QUEUE pls_dispatch_formal.sv pls_dispatch.v --top pls_dispatch_formal
order: read_slang --single-unit -D PROVE_ORDER pls_dispatch_formal.sv pls_dispatch.v --top pls_dispatch_formal
progress: read_slang --single-unit -D PROVE_PROGRESS pls_dispatch_formal.sv pls_dispatch.v --top pls_dispatch_formal
slot: read_slang --single-unit -D PROVE_SLOT pls_dispatch_formal.sv pls_dispatch.v --top pls_dispatch_formal
result: read_slang --single-unit -D PROVE_RESULT pls_dispatch_formal.sv pls_dispatch.v --top pls_dispatch_formal
prep -top pls_dispatch_formal

[files]
../rtl/pls_defs.vh
../rtl/pls_dispatch.v
pls_dispatch_formal.sv
