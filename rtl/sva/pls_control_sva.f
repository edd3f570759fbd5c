rtl/sva/pls_fifo_checker.sv
rtl/sva/pls_regs_checker.sv
rtl/sva/pls_job_tracker_checker.sv
rtl/sva/pls_dispatch_checker.sv
rtl/sva/pls_cw_buffer_checker.sv
rtl/sva/pls_stats_checker.sv
