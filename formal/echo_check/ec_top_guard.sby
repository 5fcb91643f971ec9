# The store guard with the switch's pending bank: an accepted write lands
# at the end of the next cycle, no write judged at an active or pending
# bank or in reset ever lands, the second check never drops a write, and
# prog_err_o pulses exactly for a dropped write (k-induction). The whole top
# level runs; the checker's verdict and output writes are cut free, so the
# proof holds for any checker behaviour.
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DEC_FORMAL_SWITCH -DEC_FORMAL_GUARD ec_pkg.sv ec_alu.sv ec_regarray.sv ec_vpc.sv ec_rst_sync.sv ec_prog_store.sv ec_out_ports.sv ec_fault_ctrl.sv ec_pipe.sv ec_shadow.sv ec_switch_ctrl.sv echo_check.sv ec_top_formal.sv --top ec_top_formal
cutpoint ec_top_formal/w:u_dut.shadow_mismatch ec_top_formal/w:u_dut.shadow_out_we ec_top_formal/w:u_dut.shadow_out_idx ec_top_formal/w:u_dut.shadow_out_data
prep -top ec_top_formal

# Paths are from the repository root, where make formal runs sby.
[files]
rtl/echo_check/ec_pkg.sv
rtl/echo_check/ec_alu.sv
rtl/echo_check/ec_regarray.sv
rtl/echo_check/ec_vpc.sv
rtl/echo_check/ec_rst_sync.sv
rtl/echo_check/ec_prog_store.sv
rtl/echo_check/ec_out_ports.sv
rtl/echo_check/ec_fault_ctrl.sv
rtl/echo_check/ec_pipe.sv
rtl/echo_check/ec_shadow.sv
rtl/echo_check/ec_switch_ctrl.sv
rtl/echo_check/echo_check.sv
formal/echo_check/ec_top_formal.sv
