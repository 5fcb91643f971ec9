// Lint waivers of the top-level bench build; each states its reason.
`verilator_config

// The fault test plants an upset by force and release on a register file's
// flop array; the release counts as a second writer of that always_ff
// variable. The bench writes it only between edges, never at an edge.
lint_off -rule MULTIDRIVEN -file "*/ec_regarray.sv" -match "*'mem_q'*"
