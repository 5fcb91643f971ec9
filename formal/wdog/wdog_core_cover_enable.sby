# Non-vacuity of the core proof, small CFG: from reset, through the free
# command and take inputs, the enable copies cut apart (the inverted one
# free, standing for an upset): their disagreement is a compare violation
# and the reset request follows.
[options]
mode cover
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DWDOG_FORMAL_COVER -DWDOG_FORMAL_COVER_ENABLE cmn_pkg.sv wdog_pkg.sv wdog_counter.sv wdog_key.sv wdog_core.sv wdog_core_formal.sv --top wdog_core_formal
cutpoint wdog_core_formal/w:u_dut.en_n_q
prep -top wdog_core_formal

# Paths are from the repository root, where make formal runs sby.
[files]
rtl/common/cmn_pkg.sv
rtl/wdog/wdog_pkg.sv
rtl/wdog/wdog_counter.sv
rtl/wdog/wdog_key.sv
rtl/wdog/wdog_core.sv
formal/wdog/wdog_core_formal.sv
