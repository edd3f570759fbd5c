-f rtl/sva/pls_common_sva.f
-f rtl/sva/pls_control_sva.f
-f rtl/sva/pls_seq_sva.f
-f rtl/sva/pls_frontend_sva.f
-f rtl/sva/pls_core_sva.f
-f rtl/sva/pls_bf_sva.f
-f rtl/sva/pls_encoder_sva.f
-f rtl/sva/pls_rebuild_sva.f
