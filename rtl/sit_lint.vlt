// ============================================================================
// sit_lint.vlt : Verilator lint waivers, each with its reason
// ============================================================================

`verilator_config

// The package holds constants for every unit and build; a single unit or
// a reduced build leaves some of them unused.
lint_off -rule UNUSEDPARAM -file "*/sit_pkg.sv"

// Reset is asynchronous in the logic and also used in the disable clause of
// concurrent assertions, which Verilator reports as synchronous use.
lint_off -rule SYNCASYNCNET
