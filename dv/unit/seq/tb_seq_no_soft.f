+define+PLS_NO_SOFT
-f dv/unit/seq/tb_seq.f
