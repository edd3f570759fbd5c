rtl/sva/pls_encoder_checker.sv
