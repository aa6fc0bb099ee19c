// ============================================================================
// alc_lint.vlt : Verilator lint waivers with reasons
// ============================================================================

`verilator_config

// ----------------------------------------------------------------------------
// Reset used as data
// ----------------------------------------------------------------------------

// The assertions of alc_top sample rst_ni in disable iff, which Verilator
// counts as a synchronous use. No flop takes rst_ni but those of
// alc_rst_sync.
lint_off -rule SYNCASYNCNET -file "*/alc_top.sv" -match "*'rst_ni'"

// The synchronizer stages are one vector, so the first stage feeding the
// second counts as a synchronous use of the last, which resets the design.
// The assertions of every unit sample that reset in disable iff as well.
// The bus handshake gates of alc_shared also read it as data, to keep the
// bus valids and readies low while the block is in reset, which alc_rst_sync
// asserts asynchronously and releases synchronously. Verilator does not
// report them, because they are continuous assignments.
lint_off -rule SYNCASYNCNET -file "*/alc_rst_sync.sv" -match "*.u_rst_sync.sync_q'"

// ----------------------------------------------------------------------------
// Parameters
// ----------------------------------------------------------------------------

// Package constants serve every build, and each build uses a subset.
lint_off -rule UNUSEDPARAM -file "*/alc_pkg.sv"
