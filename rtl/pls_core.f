+incdir+rtl
rtl/pls_core_rotator.v
rtl/pls_core_issue.v
rtl/pls_core_phase1.v
rtl/pls_core_phase2.v
rtl/pls_core_monitor.v
rtl/pls_core_hd_mem.v
rtl/pls_core_request.v
rtl/pls_core_phase1_ctrl.v
rtl/pls_core_phase2_ctrl.v
rtl/pls_core_mem.v
rtl/pls_core.v
