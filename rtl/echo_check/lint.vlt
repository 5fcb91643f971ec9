// Lint waivers of echo-check for Verilator; each waiver states its reason.
`verilator_config

// The package defines the full set of named constants of the specification
// (timing figures, sizes, address map); benches and proofs use the ones the
// RTL does not.
lint_off -rule UNUSEDPARAM -file "*/ec_pkg.sv"

// Address-class helpers look only at the class bits (4:3) or only at the
// index bits (2:0) of a register address by design.
lint_off -rule UNUSEDSIGNAL -file "*/ec_pkg.sv" -match "*Bits of function variable are not used: 'addr'*"

// Concurrent assertions sample the reset in their disable iff clause; no
// synchronous logic uses the asynchronous reset nets as data.
lint_off -rule SYNCASYNCNET
