rtl/sva/pls_rebuild_checker.sv
rtl/sva/pls_rebuild_acc_checker.sv
