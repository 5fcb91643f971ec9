# Restated virtual PC, checker part: the checker's PC equals vpc in every
# cycle; k-induction strengthened by the slot PCs, the per-level invariants
# and the equal register files and banks.
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DEC_FORMAL_SLOT_PC -DEC_FORMAL_SHADOW_PC -DEC_FORMAL_LEVELS ec_pkg.sv ec_alu.sv ec_regarray.sv ec_vpc.sv ec_prog_store.sv ec_pipe.sv ec_shadow.sv ec_spec_pkg.sv ec_core_formal.sv --top ec_core_formal
prep -top ec_core_formal

# Paths are from the repository root, where make formal runs sby.
[files]
rtl/echo_check/ec_pkg.sv
rtl/echo_check/ec_alu.sv
rtl/echo_check/ec_regarray.sv
rtl/echo_check/ec_vpc.sv
rtl/echo_check/ec_prog_store.sv
rtl/echo_check/ec_pipe.sv
rtl/echo_check/ec_shadow.sv
formal/echo_check/sva/ec_spec_pkg.sv
formal/echo_check/ec_core_formal.sv
