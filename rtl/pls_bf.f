+incdir+rtl
rtl/pls_bf_ctrl.v
rtl/pls_bf_synd.v
rtl/pls_bf_flip.v
rtl/pls_bf_store.v
rtl/pls_bf_engine.v
