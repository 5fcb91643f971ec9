# The proof of brake_fault_prove on CFG_SMALL (filters of one sample, the
# shortest times the CFG rules allow): the rules' edge, and a basecase that
# reaches the first release (both switches on) from reset, so a broken
# property ends in a counterexample, not in an induction failure.
[options]
mode prove
depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DBRAKE_FORMAL_CFG_SMALL -DBRAKE_FORMAL_FAULT cmn_pkg.sv cmn_sync.sv cmn_rst_sync.sv brake_pkg.sv brake_filter.sv brake_cmd_in.sv brake_seq.sv brake_readback.sv brake_tpulse.sv brake_heartbeat.sv brake_fault.sv brake_regs.sv brake.sv brake_formal_pkg.sv brake_formal.sv --top brake_formal
prep -top brake_formal

# Paths are from the repository root, where make formal runs sby.
[files]
rtl/common/cmn_pkg.sv
rtl/common/cmn_sync.sv
rtl/common/cmn_rst_sync.sv
rtl/brake/brake_pkg.sv
rtl/brake/brake_filter.sv
rtl/brake/brake_cmd_in.sv
rtl/brake/brake_seq.sv
rtl/brake/brake_readback.sv
rtl/brake/brake_tpulse.sv
rtl/brake/brake_heartbeat.sv
rtl/brake/brake_fault.sv
rtl/brake/brake_regs.sv
rtl/brake/brake.sv
formal/brake/brake_formal_pkg.sv
formal/brake/brake_formal.sv
