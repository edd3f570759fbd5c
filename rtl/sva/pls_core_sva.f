rtl/sva/pls_core_ctrl_checker.sv
rtl/sva/pls_core_issue_checker.sv
rtl/sva/pls_core_bound_checker.sv
