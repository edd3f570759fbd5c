`verilator_config

// The cores' hazard stall pulses reach the top for probing, and no register counts them.
lint_off -rule UNUSEDSIGNAL -file "*/pls_ldpc_top.v" -match "*core_hazard_stall*"

// The code table's functions are included in several modules. After inlining, Verilator
// takes each copy for one that hides the copy of an enclosing instance.
lint_off -rule VARHIDDEN -file "*" -match "*hides declaration in upper scope: 'pls_*"

