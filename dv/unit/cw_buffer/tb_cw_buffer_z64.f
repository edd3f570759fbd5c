-GZ=64
-GNUM_CORES=1
-GBF_ENGINES=1
+incdir+rtl
+incdir+dv/model
-f rtl/pls_common.f
-f rtl/pls_control.f
-f rtl/sva/pls_common_sva.f
-f rtl/sva/pls_control_sva.f
dv/unit/cw_buffer/tb_cw_buffer.sv
