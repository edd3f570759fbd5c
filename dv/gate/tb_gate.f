+incdir+rtl
+define+PLS_GATE_LEVEL
+incdir+dv/model
+incdir+dv/top
+incdir+include
dv/top/pls_tb_pkg.sv
dv/top/pls_tb_channel.sv
dv/top/pls_tb_bufmgr.sv
dv/top/pls_tb_scoreboard.sv
dv/top/pls_tb_port_checker.sv
dv/top/pls_tb.sv
dv/top/pls_tb_z64_c1.sv
dv/gate/pls_ldpc_top.sv
dv/gate/fakeram7_256x256.v
dv/gate/fakeregfile_128x64.v
