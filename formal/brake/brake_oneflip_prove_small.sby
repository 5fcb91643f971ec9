# The proof of brake_oneflip_prove on CFG_SMALL (filters of one sample, the
# shortest times the CFG rules allow): the rules' edge, and a basecase that
# reaches the first release (both switches on) from reset, so a broken
# property ends in a counterexample, not in an induction failure.
[options]
mode prove
depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DBRAKE_FORMAL_CFG_SMALL -DBRAKE_FORMAL_ONEFLIP cmn_pkg.sv cmn_sync.sv cmn_rst_sync.sv brake_pkg.sv brake_filter.sv brake_cmd_in.sv brake_seq.sv brake_readback.sv brake_tpulse.sv brake_heartbeat.sv brake_fault.sv brake_regs.sv brake.sv brake_formal_pkg.sv brake_formal.sv --top brake_formal
prep -top brake_formal
flatten
# The list below is every flop register of the block left in the harness:
# a register added to the RTL and missing here fails this count.
select -assert-count 71 t:$*ff* c:$driver$u_dut.* %i
# One enable each, g_flip[k].en = flip_i[k]; the switch registers are 0 and
# 1 (the harness's helpers name them); in a cell name the glob ? stands
# for a bracket.
abstract -state -enable g_flip[0].en c:$driver$u_dut.g_ch?0?.u_seq.sw_q
abstract -state -enable g_flip[1].en c:$driver$u_dut.g_ch?1?.u_seq.sw_q
abstract -state -enable g_flip[2].en c:$driver$u_dut.g_ch?0?.u_cmd_in.dcnt_q
abstract -state -enable g_flip[3].en c:$driver$u_dut.g_ch?0?.u_cmd_in.g_filter?0?.u_filter.level_q
abstract -state -enable g_flip[4].en c:$driver$u_dut.g_ch?0?.u_cmd_in.g_filter?0?.u_filter.run_q
abstract -state -enable g_flip[5].en c:$driver$u_dut.g_ch?0?.u_cmd_in.g_filter?1?.u_filter.level_q
abstract -state -enable g_flip[6].en c:$driver$u_dut.g_ch?0?.u_cmd_in.g_filter?1?.u_filter.run_q
abstract -state -enable g_flip[7].en c:$driver$u_dut.g_ch?0?.u_cmd_in.g_sync?0?.u_sync.stage_q?0?
abstract -state -enable g_flip[8].en c:$driver$u_dut.g_ch?0?.u_cmd_in.g_sync?0?.u_sync.stage_q?1?
abstract -state -enable g_flip[9].en c:$driver$u_dut.g_ch?0?.u_cmd_in.g_sync?1?.u_sync.stage_q?0?
abstract -state -enable g_flip[10].en c:$driver$u_dut.g_ch?0?.u_cmd_in.g_sync?1?.u_sync.stage_q?1?
abstract -state -enable g_flip[11].en c:$driver$u_dut.g_ch?0?.u_readback.age_q
abstract -state -enable g_flip[12].en c:$driver$u_dut.g_ch?0?.u_readback.sw_d_q
abstract -state -enable g_flip[13].en c:$driver$u_dut.g_ch?0?.u_readback.u_filter.level_q
abstract -state -enable g_flip[14].en c:$driver$u_dut.g_ch?0?.u_readback.u_filter.run_q
abstract -state -enable g_flip[15].en c:$driver$u_dut.g_ch?0?.u_readback.u_sync.stage_q?0?
abstract -state -enable g_flip[16].en c:$driver$u_dut.g_ch?0?.u_readback.u_sync.stage_q?1?
abstract -state -enable g_flip[17].en c:$driver$u_dut.g_ch?0?.u_seq.chop_q
abstract -state -enable g_flip[18].en c:$driver$u_dut.g_ch?0?.u_seq.pcnt_q
abstract -state -enable g_flip[19].en c:$driver$u_dut.g_ch?0?.u_seq.stable_q
abstract -state -enable g_flip[20].en c:$driver$u_dut.g_ch?0?.u_seq.state_q
abstract -state -enable g_flip[21].en c:$driver$u_dut.g_ch?0?.u_tpulse.fell_q
abstract -state -enable g_flip[22].en c:$driver$u_dut.g_ch?0?.u_tpulse.pend_q
abstract -state -enable g_flip[23].en c:$driver$u_dut.g_ch?0?.u_tpulse.tcnt_q
abstract -state -enable g_flip[24].en c:$driver$u_dut.g_ch?1?.u_cmd_in.dcnt_q
abstract -state -enable g_flip[25].en c:$driver$u_dut.g_ch?1?.u_cmd_in.g_filter?0?.u_filter.level_q
abstract -state -enable g_flip[26].en c:$driver$u_dut.g_ch?1?.u_cmd_in.g_filter?0?.u_filter.run_q
abstract -state -enable g_flip[27].en c:$driver$u_dut.g_ch?1?.u_cmd_in.g_filter?1?.u_filter.level_q
abstract -state -enable g_flip[28].en c:$driver$u_dut.g_ch?1?.u_cmd_in.g_filter?1?.u_filter.run_q
abstract -state -enable g_flip[29].en c:$driver$u_dut.g_ch?1?.u_cmd_in.g_sync?0?.u_sync.stage_q?0?
abstract -state -enable g_flip[30].en c:$driver$u_dut.g_ch?1?.u_cmd_in.g_sync?0?.u_sync.stage_q?1?
abstract -state -enable g_flip[31].en c:$driver$u_dut.g_ch?1?.u_cmd_in.g_sync?1?.u_sync.stage_q?0?
abstract -state -enable g_flip[32].en c:$driver$u_dut.g_ch?1?.u_cmd_in.g_sync?1?.u_sync.stage_q?1?
abstract -state -enable g_flip[33].en c:$driver$u_dut.g_ch?1?.u_readback.age_q
abstract -state -enable g_flip[34].en c:$driver$u_dut.g_ch?1?.u_readback.sw_d_q
abstract -state -enable g_flip[35].en c:$driver$u_dut.g_ch?1?.u_readback.u_filter.level_q
abstract -state -enable g_flip[36].en c:$driver$u_dut.g_ch?1?.u_readback.u_filter.run_q
abstract -state -enable g_flip[37].en c:$driver$u_dut.g_ch?1?.u_readback.u_sync.stage_q?0?
abstract -state -enable g_flip[38].en c:$driver$u_dut.g_ch?1?.u_readback.u_sync.stage_q?1?
abstract -state -enable g_flip[39].en c:$driver$u_dut.g_ch?1?.u_seq.chop_q
abstract -state -enable g_flip[40].en c:$driver$u_dut.g_ch?1?.u_seq.g_chop.phase_q
abstract -state -enable g_flip[41].en c:$driver$u_dut.g_ch?1?.u_seq.g_chop.scnt_q
abstract -state -enable g_flip[42].en c:$driver$u_dut.g_ch?1?.u_seq.pcnt_q
abstract -state -enable g_flip[43].en c:$driver$u_dut.g_ch?1?.u_seq.stable_q
abstract -state -enable g_flip[44].en c:$driver$u_dut.g_ch?1?.u_seq.state_q
abstract -state -enable g_flip[45].en c:$driver$u_dut.g_ch?1?.u_tpulse.fell_q
abstract -state -enable g_flip[46].en c:$driver$u_dut.g_ch?1?.u_tpulse.pend_q
abstract -state -enable g_flip[47].en c:$driver$u_dut.g_ch?1?.u_tpulse.tcnt_q
abstract -state -enable g_flip[48].en c:$driver$u_dut.u_fault.latch_q?0:0?
abstract -state -enable g_flip[49].en c:$driver$u_dut.u_fault.latch_q?1:1?
abstract -state -enable g_flip[50].en c:$driver$u_dut.u_heartbeat.hb_d_q
abstract -state -enable g_flip[51].en c:$driver$u_dut.u_heartbeat.hcnt_q
abstract -state -enable g_flip[52].en c:$driver$u_dut.u_heartbeat.u_sync.stage_q?0?
abstract -state -enable g_flip[53].en c:$driver$u_dut.u_heartbeat.u_sync.stage_q?1?
abstract -state -enable g_flip[54].en c:$driver$u_dut.u_regs.hb_timeout_q
abstract -state -enable g_flip[55].en c:$driver$u_dut.u_regs.lock_q
abstract -state -enable g_flip[56].en c:$driver$u_dut.u_regs.timing_q?0?.disc
abstract -state -enable g_flip[57].en c:$driver$u_dut.u_regs.timing_q?0?.hold_duty
abstract -state -enable g_flip[58].en c:$driver$u_dut.u_regs.timing_q?0?.hold_step
abstract -state -enable g_flip[59].en c:$driver$u_dut.u_regs.timing_q?0?.pullin
abstract -state -enable g_flip[60].en c:$driver$u_dut.u_regs.timing_q?0?.settle
abstract -state -enable g_flip[61].en c:$driver$u_dut.u_regs.timing_q?0?.tp_period
abstract -state -enable g_flip[62].en c:$driver$u_dut.u_regs.timing_q?0?.tp_width
abstract -state -enable g_flip[63].en c:$driver$u_dut.u_regs.timing_q?1?.disc
abstract -state -enable g_flip[64].en c:$driver$u_dut.u_regs.timing_q?1?.hold_duty
abstract -state -enable g_flip[65].en c:$driver$u_dut.u_regs.timing_q?1?.hold_step
abstract -state -enable g_flip[66].en c:$driver$u_dut.u_regs.timing_q?1?.pullin
abstract -state -enable g_flip[67].en c:$driver$u_dut.u_regs.timing_q?1?.settle
abstract -state -enable g_flip[68].en c:$driver$u_dut.u_regs.timing_q?1?.tp_period
abstract -state -enable g_flip[69].en c:$driver$u_dut.u_regs.timing_q?1?.tp_width
abstract -state -enable g_flip[70].en c:$driver$u_dut.u_rst_sync.chain_q
# Every listed register got its free value (abstract adds two per register,
# one on its clocked and one on its reset path): a name that matches no
# register leaves fewer.
select -assert-count 142 t:$anyseq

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
