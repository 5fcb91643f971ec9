// Lint waivers of the holding-brake driver for Verilator; each states its reason.
`verilator_config

// The package carries the specification's full set of named constants and
// types (register offsets, bit positions, widths); benches and proofs use
// the ones the RTL does not.
lint_off -rule UNUSEDPARAM -file "*/brake_pkg.sv"

// The raw reset is sampled as data only by the top level's assertions (their
// disable iff and the off-in-reset check); no logic uses it as data.
lint_off -rule SYNCASYNCNET -file "*/brake.sv" -match "*rst_ni*"

// The high side has no hold chop: its sequencer instance ignores the step
// and duty inputs, which the module keeps so both channels share one unit.
lint_off -rule UNUSEDSIGNAL -file "*/brake_seq.sv" -match "*hold_step_i*"
lint_off -rule UNUSEDSIGNAL -file "*/brake_seq.sv" -match "*hold_duty_i*"

// timing_reset() takes the whole CFG and reads only its reset-value fields.
lint_off -rule UNUSEDSIGNAL -file "*/brake_pkg.sv" -match "*'cfg'*"

// Bit 15 of the STATE word is LOCK, which the register block fills in itself.
lint_off -rule UNUSEDSIGNAL -file "*/brake_regs.sv" -match "*'state_i'[15]*"

