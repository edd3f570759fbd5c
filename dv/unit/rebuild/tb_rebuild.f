+incdir+rtl
+incdir+dv/model
-f rtl/pls_common.f
rtl/pls_fifo.v
-f rtl/pls_rebuild.f
-f rtl/sva/pls_common_sva.f
rtl/sva/pls_fifo_checker.sv
-f rtl/sva/pls_rebuild_sva.f
dv/unit/rebuild/tb_rebuild.sv
