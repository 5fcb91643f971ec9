// Lint waivers of the top-level bench build; each states its reason.
`verilator_config

// The fault test plants an upset by force and release on a register file's
// flop array; the release counts as a second writer of that always_ff
// variable. The bench writes it only between edges, never at an edge.
lint_off -rule MULTIDRIVEN -file "*/ec_regarray.sv" -match "*'mem_q'*"
// The fault_causes test plants upsets the same way in the pipeline's RT
// slot, the checker's PC and one switch controller copy's state.
lint_off -rule MULTIDRIVEN -file "*/ec_pipe.sv" -match "*'rt_q'*"
lint_off -rule MULTIDRIVEN -file "*/ec_shadow.sv" -match "*'pc_q'*"
lint_off -rule MULTIDRIVEN -file "*/ec_switch_ctrl.sv" -match "*'status_q'*"
// And in either machine's bank select.
lint_off -rule MULTIDRIVEN -file "*/ec_pipe.sv" -match "*'bank_q'*"
lint_off -rule MULTIDRIVEN -file "*/ec_shadow.sv" -match "*'bank_q'*"
// The reset_late_release test puts first-stage flops of the reset
// synchronizer's chains back to 0 the same way.
lint_off -rule MULTIDRIVEN -file "*/ec_rst_sync.sv" -match "*'sync_q'*"
