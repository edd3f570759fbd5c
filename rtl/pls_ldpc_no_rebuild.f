+define+PLS_NO_REBUILD
-f rtl/pls_ldpc.f
