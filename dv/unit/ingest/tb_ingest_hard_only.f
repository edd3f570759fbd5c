+define+PLS_NO_SOFT
-f dv/unit/ingest/tb_ingest.f
