+incdir+rtl
+incdir+dv/model
-f rtl/pls_common.f
-f rtl/pls_core.f
-f rtl/sva/pls_common_sva.f
-f rtl/sva/pls_core_sva.f
dv/core/pls_core_tb_pkg.sv
dv/core/pls_core_slot_model.sv
dv/core/pls_core_hd_reader.sv
dv/core/pls_core_port_checker.sv
dv/core/tb_core.sv
dv/core/tb_core_z64.sv
