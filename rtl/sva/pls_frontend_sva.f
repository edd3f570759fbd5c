rtl/sva/pls_synd_acc_checker.sv
rtl/sva/pls_ingest_checker.sv
rtl/sva/pls_release_checker.sv
