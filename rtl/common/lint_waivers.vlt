`verilator_config

// Assertions sample the reset in disable iff, which Verilator counts as a
// synchronous use of an asynchronous reset. The lint target checks this rule
// again with assertions left out, so real mixed use is still found.
lint_off -rule SYNCASYNCNET

// The address helpers of the package take a whole line address or set and
// return one field of it
lint_off -rule UNUSEDSIGNAL -file "*/nhn_pkg.sv" -match "Bits of function variable are not used: 'addr'*"
lint_off -rule UNUSEDSIGNAL -file "*/nhn_pkg.sv" -match "Bits of function variable are not used: 'set'*"

// The DMA and debug ports have no snoop channel, so the top level leaves the
// snoop outputs of their port instances unread
lint_off -rule UNUSEDSIGNAL -file "*/nhn_coh_sub.sv" -match "Signal is not used: 'snp'*"
lint_off -rule UNUSEDSIGNAL -file "*/nhn_coh_sub.sv" -match "Signal is not used: 'snp_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*/nhn_coh_sub.sv" -match "Signal is not used: 'snp_out_ready_p'*"

// The supply's free tracker count is kept for probes and status, and the top
// level does not read it
lint_off -rule UNUSEDSIGNAL -file "*/nhn_coh_sub.sv" -match "Signal is not used: 'free_count'*"

// Package constants for units not built yet, and port numbers that the
// testbenches use
lint_off -rule UNUSEDPARAM -file "*/nhn_pkg.sv" -match "Parameter is not used: 'MdCacheBytes'*"
lint_off -rule UNUSEDPARAM -file "*/nhn_pkg.sv" -match "Parameter is not used: 'CryptoLatency'*"
lint_off -rule UNUSEDPARAM -file "*/nhn_pkg.sv" -match "Parameter is not used: 'PageAddrW'*"
lint_off -rule UNUSEDPARAM -file "*/nhn_pkg.sv" -match "Parameter is not used: 'PortDma'*"
lint_off -rule UNUSEDPARAM -file "*/nhn_pkg.sv" -match "Parameter is not used: 'PortDebug'*"

// The field helpers of the memory protection package take a whole line or
// address and return one field of it
lint_off -rule UNUSEDSIGNAL -file "*/nhn_mp_pkg.sv" -match "Bits of function variable are not used: *"

// Layout constants of the memory protection package that only some units use
lint_off -rule UNUSEDPARAM -file "*/nhn_mp_pkg.sv" -match "Parameter is not used: *"

// The two-level searches pad a width that is not a multiple of eight up to
// whole groups, and the padding's results are never read
lint_off -rule UNUSEDSIGNAL -file "*/nhn_prio_enc.sv" -match "Bits of signal are not used: 'onehot_pad'*"
lint_off -rule UNUSEDSIGNAL -file "*/nhn_rr_arb.sv" -match "Bits of function variable are not used: 'above'*"
