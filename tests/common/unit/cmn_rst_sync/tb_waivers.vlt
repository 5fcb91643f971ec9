// Lint waivers of the reset synchronizer bench for Verilator.
`verilator_config

// The stimulus places rst_ni at phases held in variables (fixed and random
// offsets in the cycle, stopped-clock times); every such delay is at least
// one time unit, so no zero-delay scheduling is needed.
lint_off -rule ZERODLY -file "*tests/common/unit/cmn_rst_sync/tb_cmn_rst_sync.sv"
