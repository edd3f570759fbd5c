-GNUM_CORES=1
-GBF_ENGINES=1
-f rtl/pls_common.f
-f rtl/pls_control.f
-f rtl/sva/pls_common_sva.f
-f rtl/sva/pls_control_sva.f
dv/unit/dispatch/tb_dispatch.sv
