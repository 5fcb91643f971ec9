// Lint waivers of the snslink top benches for Verilator.
`verilator_config

// The orphan-frame test plants one upset by force and release of the
// sampler's period count; the release counts as a second writer of it.
lint_off -rule MULTIDRIVEN -file "*/snslink_sampler.sv" -match "*periods_q*"
