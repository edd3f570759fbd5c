rtl/sva/pls_ram_1p_checker.sv
rtl/sva/pls_ram_1r1w_checker.sv
