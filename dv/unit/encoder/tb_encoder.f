+incdir+rtl
+incdir+dv/model
-f rtl/pls_common.f
rtl/pls_fifo.v
-f rtl/pls_encoder.f
-f rtl/sva/pls_common_sva.f
rtl/sva/pls_fifo_checker.sv
-f rtl/sva/pls_encoder_sva.f
dv/unit/encoder/tb_encoder.sv
