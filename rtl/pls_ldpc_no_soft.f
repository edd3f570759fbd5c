+define+PLS_NO_SOFT
-f rtl/pls_ldpc.f
