# snslink_crc against the harness's whole-message CRC function for every
# width 3 to 16, polynomial, initial value, final XOR, reflection and
# message of 0 to 64 bits, the first bit one cycle after a lone load. The harness feeds
# its last bit by step 64 and checks at step 65; nothing changes after, so
# this depth reaches every state the harness can reach.
[options]
mode bmc
depth 66

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS cmn_pkg.sv snslink_pkg.sv snslink_crc.sv snslink_crc_formal.sv --top snslink_crc_formal -G FIRST_WITH_LOAD=0
prep -top snslink_crc_formal

# Paths are from the repository root, where make formal runs sby.
[files]
rtl/common/cmn_pkg.sv
rtl/snslink/snslink_pkg.sv
rtl/snslink/snslink_crc.sv
formal/snslink/snslink_crc_formal.sv
