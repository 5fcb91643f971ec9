# Non-vacuity of the interlock proof: every cover of the harness must be
# reached (both sides on, a turn-on exactly 8 clocks after the other side
# turned off, suppressions); the assertions stay on in every trace found.
[options]
mode cover
depth 30

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DPWM_FORMAL cmn_pkg.sv pwm_pkg.sv pwm_interlock.sv pwm_shoot_through_check.sv pwm_interlock_formal.sv --top pwm_interlock_formal
prep -top pwm_interlock_formal

# Paths are from the repository root, where make formal runs sby.
[files]
rtl/common/cmn_pkg.sv
rtl/pwm/pwm_pkg.sv
rtl/pwm/pwm_interlock.sv
formal/pwm/pwm_shoot_through_check.sv
formal/pwm/pwm_interlock_formal.sv
