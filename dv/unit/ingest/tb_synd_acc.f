+incdir+rtl
+incdir+dv/model
-f rtl/pls_common.f
-f rtl/pls_frontend.f
-f rtl/pls_control.f
-f rtl/sva/pls_common_sva.f
-f rtl/sva/pls_frontend_sva.f
-f rtl/sva/pls_control_sva.f
dv/unit/ingest/tb_synd_acc.sv
