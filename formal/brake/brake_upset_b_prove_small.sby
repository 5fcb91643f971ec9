# The proof of brake_upset_b_prove on CFG_SMALL (filters of one sample, the
# shortest times the CFG rules allow): the rules' edge, and a basecase that
# reaches the first release (both switches on) from reset, so a broken
# property ends in a counterexample, not in an induction failure.
[options]
mode prove
depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DBRAKE_FORMAL_CFG_SMALL -DBRAKE_FORMAL_UPSET_B cmn_pkg.sv cmn_sync.sv cmn_rst_sync.sv brake_pkg.sv brake_filter.sv brake_cmd_in.sv brake_seq.sv brake_readback.sv brake_tpulse.sv brake_heartbeat.sv brake_fault.sv brake_regs.sv brake.sv brake_formal_pkg.sv brake_formal.sv --top brake_formal
prep -top brake_formal
flatten
# Channel B's lane; the glob ? stands for the generate index brackets.
abstract -state w:u_dut.g_ch?1?.*
abstract -state -slice 323:162 w:u_dut.u_regs.timing_q
abstract -state -slice 1 w:u_dut.u_fault.latch_q
# Shared flops.
abstract -state w:u_dut.u_heartbeat.* w:u_dut.u_rst_sync.* w:u_dut.u_fault.cause_q
abstract -state w:u_dut.u_regs.status_q w:u_dut.u_regs.irq_en_q w:u_dut.u_regs.irq_q w:u_dut.u_regs.lock_q w:u_dut.u_regs.hb_timeout_q w:u_dut.u_regs.rsp_valid_q w:u_dut.u_regs.rsp_error_q w:u_dut.u_regs.rsp_rdata_q
# The accepted clear is free too: the intact channel's latch must fall only
# on its own view's engage, whatever the register block lets through.
abstract -value w:u_dut.clear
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
