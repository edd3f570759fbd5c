+define+PLS_NO_REBUILD
-f dv/unit/seq/tb_seq.f
