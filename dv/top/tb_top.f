+incdir+rtl
+incdir+dv/model
+incdir+dv/top
+incdir+include
+define+PLS_TB_FRAMING_FLAG_PENDING
-f rtl/pls_ldpc.f
-f rtl/pls_sva.f
dv/top/pls_tb_pkg.sv
dv/top/pls_tb_channel.sv
dv/top/pls_tb_bufmgr.sv
dv/top/pls_tb_scoreboard.sv
dv/top/pls_tb_port_checker.sv
dv/top/pls_tb.sv
dv/top/pls_tb_z64_c1.sv
dv/top/pls_tb_z64_c4.sv
dv/top/pls_tb_z256_c1.sv
dv/top/pls_tb_z256_c4.sv
dv/top/pls_tb_header.c
