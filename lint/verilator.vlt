`verilator_config

// The write-path encoder is not built yet, so its input stream is unread.
lint_off -rule UNUSEDSIGNAL -file "*/pls_ldpc_top.v" -match "*s_wr_t*"
lint_off -rule UNUSEDSIGNAL -file "*/pls_ldpc_top.v" -match "*m_wr_tready*"

// CRC insertion belongs to the encoder, which is not built yet.
lint_off -rule UNUSEDSIGNAL -file "*/pls_ldpc_top.v" -match "*cfg_crc_insert*"

// Hazard stall pulses feed the statistics unit, which is not built yet.
lint_off -rule UNUSEDSIGNAL -file "*/pls_ldpc_top.v" -match "*core_hazard_stall*"

// The code table's functions are included in several modules. After inlining, Verilator
// takes each copy for one that hides the copy of an enclosing instance.
lint_off -rule VARHIDDEN -file "*" -match "*hides declaration in upper scope: 'pls_*"
