# wdog_core with every crossing input free in every cycle and resets at any
# time, default CFG: the counter copies and the enable copies never differ
# without an upset; a violation (as the specification defines it, restated
# in the harness from the core's registers and inputs) raises the reset
# request in the next clock, which is high for exactly RESP clocks after the
# last violation and at no other time; every cause is recorded; RESP never
# drops below its floor (k-induction).
[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS cmn_pkg.sv wdog_pkg.sv wdog_counter.sv wdog_key.sv wdog_core.sv wdog_core_formal.sv --top wdog_core_formal
prep -top wdog_core_formal

# Paths are from the repository root, where make formal runs sby.
[files]
rtl/common/cmn_pkg.sv
rtl/wdog/wdog_pkg.sv
rtl/wdog/wdog_counter.sv
rtl/wdog/wdog_key.sv
rtl/wdog/wdog_core.sv
formal/wdog/wdog_core_formal.sv
