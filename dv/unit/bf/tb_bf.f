+incdir+rtl
+incdir+dv/model
-f rtl/pls_common.f
-f rtl/pls_bf.f
-f rtl/sva/pls_common_sva.f
-f rtl/sva/pls_bf_sva.f
dv/unit/bf/tb_bf.sv
