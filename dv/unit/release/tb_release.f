+incdir+rtl
+incdir+dv/model
-f rtl/pls_common.f
-f rtl/pls_frontend.f
rtl/pls_rebuild_acc.v
-f rtl/sva/pls_common_sva.f
-f rtl/sva/pls_frontend_sva.f
rtl/sva/pls_rebuild_acc_checker.sv
dv/unit/release/tb_release.sv
