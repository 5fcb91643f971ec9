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
read_slang -DSYNTHESIS -DPWM_FORMAL -DPWM_FORMAL_COVER -f rtl/pwm/pwm.f formal/pwm/pwm_shoot_through_check.sv formal/pwm/pwm_top_formal_pkg.sv formal/pwm/pwm_top_formal.sv --top pwm_top_formal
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
