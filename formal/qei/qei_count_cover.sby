# Non-vacuity of the qei count proof: every cover of the harness must be
# reached (counts both ways, wraps at MAX both ways and at 2^32 - 1, a
# phase error, a load and an index reset meeting a count); the
# assertions stay on in every trace found.
[options]
mode cover
depth 12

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
