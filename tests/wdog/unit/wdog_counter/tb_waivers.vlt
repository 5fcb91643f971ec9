// Lint waiver of the counter-pair bench for Verilator.
`verilator_config

// The bench plants upsets by force and release of either copy; the release
// counts as a second writer of the copy's flops.
lint_off -rule MULTIDRIVEN -file "*/wdog_counter.sv" -match "*cnt_q*"
lint_off -rule MULTIDRIVEN -file "*/wdog_counter.sv" -match "*cnt_inv_q*"
