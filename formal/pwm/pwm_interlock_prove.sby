# pwm_interlock alone, CFG's default minimum dead time (8 clocks): never
# both sides on, and each side off for at least 8 clocks after the other
# turned off, for every request sequence and reset; k-induction (the base
# case of 24 steps reaches a turn-on after a full dead time from reset).
[options]
mode prove
depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DPWM_FORMAL -f rtl/pwm/pwm.f formal/pwm/pwm_shoot_through_check.sv formal/pwm/pwm_interlock_formal.sv --top pwm_interlock_formal
prep -top pwm_interlock_formal

# Paths are from the repository root, where make formal runs sby. The RTL
# comes from the block's file list, so a new RTL file is added there once:
# its folders are copied whole (destination, then source) and read_slang
# reads rtl/pwm/pwm.f inside the copy. The harness files are named here.
[files]
rtl/common rtl/common
rtl/pwm rtl/pwm
formal/pwm/pwm_shoot_through_check.sv formal/pwm/pwm_shoot_through_check.sv
formal/pwm/pwm_interlock_formal.sv formal/pwm/pwm_interlock_formal.sv
