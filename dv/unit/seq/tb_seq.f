+incdir+rtl
-f rtl/pls_common.f
-f rtl/sva/pls_common_sva.f
-f rtl/pls_seq.f
-f rtl/sva/pls_seq_sva.f
dv/unit/seq/tb_seq.sv
