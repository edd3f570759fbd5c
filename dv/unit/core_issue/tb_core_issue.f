+incdir+rtl
rtl/pls_core_issue.v
rtl/sva/pls_core_issue_checker.sv
dv/unit/core_issue/tb_core_issue.sv
