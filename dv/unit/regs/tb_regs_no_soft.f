+define+PLS_NO_SOFT
-f rtl/pls_common.f
-f rtl/pls_control.f
-f rtl/sva/pls_common_sva.f
-f rtl/sva/pls_control_sva.f
dv/unit/regs/tb_regs.sv
