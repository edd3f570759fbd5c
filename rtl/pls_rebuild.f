+incdir+rtl
rtl/pls_rebuild_acc.v
rtl/pls_rebuild.v
