-f rtl/pls_ldpc.f
