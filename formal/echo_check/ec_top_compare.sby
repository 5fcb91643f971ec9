# The top level's compares against the specification: the PC cause counts
# a bank difference except in a load cycle of both switch copies, the
# switch cause is the copies' compare without their started flags in such
# a cycle, and fault_o takes it in the same cycle (k-induction). Both
# copies' state, the checker's verdict, output writes and bank select are
# cut free, so every pair of copy states an upset could leave is covered.
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DEC_FORMAL_SHADOW_BANK_FREE -DEC_FORMAL_COMPARE ec_pkg.sv ec_alu.sv ec_regarray.sv ec_vpc.sv ec_rst_sync.sv ec_prog_store.sv ec_out_ports.sv ec_fault_ctrl.sv ec_pipe.sv ec_shadow.sv ec_switch_ctrl.sv echo_check.sv ec_top_formal.sv --top ec_top_formal
cutpoint ec_top_formal/w:u_dut.shadow_mismatch ec_top_formal/w:u_dut.shadow_out_we ec_top_formal/w:u_dut.shadow_out_idx ec_top_formal/w:u_dut.shadow_out_data ec_top_formal/w:u_dut.shadow_bank ec_top_formal/w:u_dut.u_switch_a.status_q ec_top_formal/w:u_dut.u_switch_b.status_q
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
