-f rtl/pls_common.f
-f rtl/pls_control.f
-f rtl/pls_seq.f
-f rtl/pls_frontend.f
-f rtl/pls_core.f
-f rtl/pls_bf.f
-f rtl/pls_encoder.f
-f rtl/pls_rebuild.f
rtl/pls_ldpc_top.v
