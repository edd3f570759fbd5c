rtl/sva/pls_seq_fifo_checker.sv
rtl/sva/pls_seq_slots_checker.sv
rtl/sva/pls_seq_wait_checker.sv
rtl/sva/pls_seq_checker.sv
rtl/sva/pls_seq_rid_checker.sv
