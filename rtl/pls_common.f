+incdir+rtl
rtl/pls_ram_1p.v
rtl/pls_ram_1r1w.v
rtl/pls_popcount.v
