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
lint_off -rule UNUSEDSIGNAL -file "*/nhn_top.sv" -match "Signal is not used: 'snp'*"
lint_off -rule UNUSEDSIGNAL -file "*/nhn_top.sv" -match "Signal is not used: 'snp_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*/nhn_top.sv" -match "Signal is not used: 'snp_out_ready_p'*"
