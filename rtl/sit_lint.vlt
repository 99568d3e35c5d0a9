// ============================================================================
// sit_lint.vlt : Verilator lint waivers, each with its reason
// ============================================================================

`verilator_config

// The package also holds constants that only the benches, the proofs or
// the reduced configuration read (TUSER bit positions, the reduced
// configuration switch, the rotation interval, the σ fraction width).
lint_off -rule UNUSEDPARAM -file "*/sit_pkg.sv"

// Reset is asynchronous in the logic and also used in the disable clause of
// concurrent assertions, which Verilator reports as synchronous use.
lint_off -rule SYNCASYNCNET

// The engine takes the shared load, whose K field only the K-best lanes read.
lint_off -rule UNUSEDSIGNAL -file "*/sit_tse.sv" -match "Bits of signal are not used: 'load_i'*"
