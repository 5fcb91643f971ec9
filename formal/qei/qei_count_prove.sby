# qei_decoder and qei_counter together, with the filters' outputs (A, B),
# the mode, enable, reset mode, MAX, index reset and load free in every
# cycle and resets at any time: no count without a filtered edge, at most
# one step per cycle, wrap at the maximum both ways, phase errors never
# count, and the position equal to the specification's counter;
# k-induction.
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS cmn_pkg.sv qei_pkg.sv qei_decoder.sv qei_counter.sv qei_count_formal.sv --top qei_count_formal
prep -top qei_count_formal

# Paths are from the repository root, where make formal runs sby.
[files]
rtl/common/cmn_pkg.sv
rtl/qei/qei_pkg.sv
rtl/qei/qei_decoder.sv
rtl/qei/qei_counter.sv
formal/qei/qei_count_formal.sv
