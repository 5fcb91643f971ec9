# Non-vacuity of the block proof: from reset, through bus writes alone,
# each side of pair 0 turns on and off, and an interlock suppression on
# pair 0 raises the interrupt (IRQ_EN writes restricted to that bit here);
# the shoot-through assertions stay on in every trace found.
[options]
mode cover
depth 40

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DPWM_FORMAL -DPWM_FORMAL_COVER cmn_pkg.sv cmn_sync.sv cmn_rst_sync.sv pwm_pkg.sv pwm_interlock.sv pwm_timebase.sv pwm_compare.sv pwm_action.sv pwm_deadband.sv pwm_trip.sv pwm_event.sv pwm_regs.sv pwm.sv pwm_shoot_through_check.sv pwm_top_formal_pkg.sv pwm_top_formal.sv --top pwm_top_formal
prep -top pwm_top_formal

# Paths are from the repository root, where make formal runs sby.
[files]
rtl/common/cmn_pkg.sv
rtl/common/cmn_sync.sv
rtl/common/cmn_rst_sync.sv
rtl/pwm/pwm_pkg.sv
rtl/pwm/pwm_interlock.sv
rtl/pwm/pwm_timebase.sv
rtl/pwm/pwm_compare.sv
rtl/pwm/pwm_action.sv
rtl/pwm/pwm_deadband.sv
rtl/pwm/pwm_trip.sv
rtl/pwm/pwm_event.sv
rtl/pwm/pwm_regs.sv
rtl/pwm/pwm.sv
formal/pwm/pwm_shoot_through_check.sv
formal/pwm/pwm_top_formal_pkg.sv
formal/pwm/pwm_top_formal.sv
