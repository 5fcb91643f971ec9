// Lint waiver of the output-port bench for Verilator.
`verilator_config

// The bench plants upsets by force and release of the vote copies; the
// release counts as a second writer of the flop array.
lint_off -rule MULTIDRIVEN -file "*/ec_out_ports.sv" -match "*copy_q*"
// The same for the commit registers.
lint_off -rule MULTIDRIVEN -file "*/ec_out_ports.sv" -match "*commit_q*"

// The model steps with blocking assignments at the clock edge, ahead of the
// design's nonblocking updates, and samples the reset there.
lint_off -rule BLKSEQ -file "*/tb_ec_out_ports.sv"
lint_off -rule SYNCASYNCNET -file "*/tb_ec_out_ports.sv" -match "*rst_n*"
