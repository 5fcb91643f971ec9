// Lint waivers of the wdog top bench for Verilator.
`verilator_config

// The bench plants upsets by force and release of the second counter copy;
// the release counts as a second writer of the copy's flops.
lint_off -rule MULTIDRIVEN -file "*/wdog_counter.sv" -match "*cnt_inv_q*"
