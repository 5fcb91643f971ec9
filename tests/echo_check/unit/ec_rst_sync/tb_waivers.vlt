// Lint waivers of the reset synchronizer bench for Verilator.
`verilator_config

// The bench plants upsets by force and release of the synchronizer chains;
// the release counts as a second writer of the chain array.
lint_off -rule MULTIDRIVEN -file "*/ec_rst_sync.sv" -match "*sync_q*"

// The model counts edges with blocking assignments at the clock edge, ahead
// of the design's nonblocking updates, and samples the raw reset there.
lint_off -rule BLKSEQ -file "*/tb_ec_rst_sync.sv"
lint_off -rule SYNCASYNCNET -file "*/tb_ec_rst_sync.sv" -match "*rst_n_in*"
