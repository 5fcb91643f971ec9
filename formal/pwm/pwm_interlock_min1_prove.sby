# pwm_interlock alone, the smallest minimum dead time (1 clock): never
# both sides on, and each side off for at least 1 clock after the other
# turned off, for every request sequence and reset; k-induction.
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DPWM_FORMAL cmn_pkg.sv pwm_pkg.sv pwm_interlock.sv pwm_shoot_through_check.sv pwm_interlock_formal.sv --top pwm_interlock_formal -G MIN_DEAD=1
prep -top pwm_interlock_formal

# Paths are from the repository root, where make formal runs sby.
[files]
rtl/common/cmn_pkg.sv
rtl/pwm/pwm_pkg.sv
rtl/pwm/pwm_interlock.sv
formal/pwm/pwm_shoot_through_check.sv
formal/pwm/pwm_interlock_formal.sv
