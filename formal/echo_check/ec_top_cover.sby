# Reachability of the cases the top-level control proofs speak about, under
# the same free pins and cut checker outputs (bank select included): every
# cover must be reached.
# The switch, fault, output and guard assertions stay on (but for the two
# that the second check never drops a write: the free checker bank can make
# it drop one): one failing on a trace found fails the run.
[options]
mode cover
depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DEC_FORMAL_SHADOW_BANK_FREE -DEC_FORMAL_SWITCH -DEC_FORMAL_FAULT -DEC_FORMAL_OUT -DEC_FORMAL_GUARD -DEC_FORMAL_TOP_COVER ec_pkg.sv ec_alu.sv ec_regarray.sv ec_vpc.sv ec_rst_sync.sv ec_prog_store.sv ec_out_ports.sv ec_fault_ctrl.sv ec_pipe.sv ec_shadow.sv ec_switch_ctrl.sv echo_check.sv ec_top_formal.sv --top ec_top_formal
cutpoint ec_top_formal/w:u_dut.shadow_mismatch ec_top_formal/w:u_dut.shadow_out_we ec_top_formal/w:u_dut.shadow_out_idx ec_top_formal/w:u_dut.shadow_out_data ec_top_formal/w:u_dut.shadow_bank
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
