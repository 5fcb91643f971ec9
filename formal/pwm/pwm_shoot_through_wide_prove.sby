# The whole pwm block with the widest CFG (8 pairs, 8 trip inputs, minimum
# dead time 2, cycle-by-cycle trips out of reset): no pair has both sides
# on and no side turns on within 2 clocks after the other turned off, at
# the pins, for any bus requests, trip and sync inputs and resets.
[options]
mode prove
depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DPWM_FORMAL -DPWM_FORMAL_CFG_WIDE -f rtl/pwm/pwm.f formal/pwm/pwm_shoot_through_check.sv formal/pwm/pwm_top_formal_pkg.sv formal/pwm/pwm_top_formal.sv --top pwm_top_formal
prep -top pwm_top_formal

# Paths are from the repository root, where make formal runs sby. The RTL
# comes from the block's file list, so a new RTL file is added there once:
# its folders are copied whole (destination, then source) and read_slang
# reads rtl/pwm/pwm.f inside the copy. The harness files are named here.
[files]
rtl/common rtl/common
rtl/pwm rtl/pwm
formal/pwm/pwm_shoot_through_check.sv formal/pwm/pwm_shoot_through_check.sv
formal/pwm/pwm_top_formal_pkg.sv formal/pwm/pwm_top_formal_pkg.sv
formal/pwm/pwm_top_formal.sv formal/pwm/pwm_top_formal.sv
