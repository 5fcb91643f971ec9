# Non-vacuity of the CRC equivalence: the check cycle is reached with an
# empty and a full 64-bit message, reflected and not, at widths 3 and 16,
# and with a 37-bit message whose CRC is not 0; the assertion stays on in
# every trace found.
[options]
mode cover
depth 66

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS cmn_pkg.sv snslink_pkg.sv snslink_crc.sv snslink_crc_formal.sv --top snslink_crc_formal
prep -top snslink_crc_formal

# Paths are from the repository root, where make formal runs sby.
[files]
rtl/common/cmn_pkg.sv
rtl/snslink/snslink_pkg.sv
rtl/snslink/snslink_crc.sv
formal/snslink/snslink_crc_formal.sv
