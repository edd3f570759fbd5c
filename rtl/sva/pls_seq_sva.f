rtl/sva/pls_seq_checker.sv
