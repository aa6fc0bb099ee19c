// ============================================================================
// alc_lint.vlt : Verilator lint waivers with reasons
// ============================================================================

`verilator_config

// Assertions sample rst_ni in disable iff, which Verilator reports as a
// synchronous use of the asynchronous reset. No logic uses it that way.
lint_off -rule SYNCASYNCNET

// Package constants serve every build, and each build uses a subset.
lint_off -rule UNUSEDPARAM -file "*/alc_pkg.sv"
