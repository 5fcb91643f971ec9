# The reference's ivpc against the checker's PC with fetch never stopped
# after the start (no drain bubble): k-induction, strengthened as the
# mismatch proof and by the reference's "empty levels only below" lemmas.
# It passing while ivpc_reference_xfail fails shows that every
# counterexample to the reference's form needs a drain bubble.
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DEC_FORMAL_NO_BUBBLE -DEC_FORMAL_IVPC_REFERENCE -DEC_FORMAL_SLOT_PC -DEC_FORMAL_SHADOW_PC -DEC_FORMAL_LEVELS ec_pkg.sv ec_alu.sv ec_regarray.sv ec_vpc.sv ec_prog_store.sv ec_pipe.sv ec_shadow.sv ec_spec_pkg.sv ec_core_formal.sv --top ec_core_formal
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
