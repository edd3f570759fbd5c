[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang --single-unit pls_job_tracker_formal.sv pls_ram_1r1w.v pls_fifo.v pls_job_tracker.v --top pls_job_tracker_formal
prep -top pls_job_tracker_formal

[files]
../rtl/pls_defs.vh
../rtl/pls_ram_1r1w.v
../rtl/pls_fifo.v
../rtl/pls_job_tracker.v
pls_job_tracker_formal.sv
