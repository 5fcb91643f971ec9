// Lint waivers of the PWM generator for Verilator; each states its reason.
`verilator_config

// The package carries the specification's full set of named constants and
// types (register offsets, codes, widths); benches and proofs use the ones
// the RTL does not.
lint_off -rule UNUSEDPARAM -file "*/pwm_pkg.sv"

// DB_DELAY's reserved bits are cleared by its write mask; only the two delay
// fields are taken from the merged write word before the clamp.
lint_off -rule UNUSEDSIGNAL -file "*/pwm_regs.sv" -match "*'db_merged'[31:26,15:10]*"

// The raw reset is sampled as data only by the reset synchronizer's
// assertion, in its disable iff clause; no logic uses it as data.
lint_off -rule SYNCASYNCNET -file "*/pwm.sv" -match "*rst_ni*"
