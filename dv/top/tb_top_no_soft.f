+define+PLS_NO_SOFT
-f dv/top/tb_top.f
