+define+PLS_NO_SOFT
-f dv/unit/cw_buffer/tb_cw_buffer.f
