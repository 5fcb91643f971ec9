# Non-vacuity of the core proof, small CFG: from reset, through the free
# command and take inputs, a valid service, an expiry, each violation cause
# (the counter compare with the inverted copy cut free, standing for an
# upset), a cause clear, a complete reset-request pulse, an early warning.
[options]
mode cover
depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DWDOG_FORMAL_COVER cmn_pkg.sv wdog_pkg.sv wdog_counter.sv wdog_key.sv wdog_core.sv wdog_core_formal.sv --top wdog_core_formal
cutpoint wdog_core_formal/w:u_dut.u_counter.cnt_inv_q
prep -top wdog_core_formal

# Paths are from the repository root, where make formal runs sby.
[files]
rtl/common/cmn_pkg.sv
rtl/wdog/wdog_pkg.sv
rtl/wdog/wdog_counter.sv
rtl/wdog/wdog_key.sv
rtl/wdog/wdog_core.sv
formal/wdog/wdog_core_formal.sv
