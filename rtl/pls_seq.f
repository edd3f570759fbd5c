+incdir+rtl
rtl/pls_seq_fifo.v
rtl/pls_seq_slots.v
rtl/pls_seq_rid.v
rtl/pls_seq_timer.v
rtl/pls_seq_read_out.v
rtl/pls_seq_queues.v
rtl/pls_seq_wait.v
rtl/pls_seq_decide.v
rtl/pls_seq_state.v
rtl/pls_seq_front.v
rtl/pls_seq.v
