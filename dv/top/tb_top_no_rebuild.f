+define+PLS_NO_REBUILD
-f dv/top/tb_top.f
