+incdir+rtl
rtl/pls_fifo.v
rtl/pls_regs_retry_table.v
rtl/pls_regs_sticky.v
rtl/pls_regs_read.v
rtl/pls_regs_write.v
rtl/pls_regs_config.v
rtl/pls_regs_status.v
rtl/pls_regs.v
rtl/pls_stats.v
rtl/pls_job_tracker.v
rtl/pls_dispatch.v
rtl/pls_soft_assembler.v
rtl/pls_soft_planes.v
rtl/pls_cw_buffer.v
