+incdir+rtl
rtl/pls_crc32c.v
rtl/pls_synd_acc.v
rtl/pls_ingest.v
rtl/pls_release_check.v
rtl/pls_release_out.v
rtl/pls_release.v
