+incdir+rtl
rtl/pls_encoder_crc.v
rtl/pls_encoder_fold.v
rtl/pls_encoder.v
