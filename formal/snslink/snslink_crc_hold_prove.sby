# snslink_crc: a cycle without load or bit changes nothing (free inputs,
# any parameters); with the equivalence proofs this covers messages with
# gaps between bits. k-induction.
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS cmn_pkg.sv snslink_pkg.sv snslink_crc.sv snslink_crc_hold_formal.sv --top snslink_crc_hold_formal
prep -top snslink_crc_hold_formal

# Paths are from the repository root, where make formal runs sby.
[files]
rtl/common/cmn_pkg.sv
rtl/snslink/snslink_pkg.sv
rtl/snslink/snslink_crc.sv
formal/snslink/snslink_crc_hold_formal.sv
