// Simulator configuration of the ec_prog_store bench: only the two bank
// bits the bench flips through VPI are made public, so no other code (the
// package's functions among them) is kept with coverage counters it never
// reaches in this bench.
`verilator_config
public_flat_rw -module "ec_prog_store" -var "write_bank_q"
public_flat_rw -module "ec_prog_store" -var "write_bank_copy_q"
