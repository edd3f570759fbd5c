rtl/sva/pls_bf_engine_checker.sv
