// Lint waivers of echo-check for Verilator; each waiver states its reason.
`verilator_config

// The package defines the full set of named constants of the specification
// (timing figures, sizes, address map); benches and proofs use the ones the
// RTL does not.
lint_off -rule UNUSEDPARAM -file "*/ec_pkg.sv"

// Address-class helpers look only at the class bits (4:3) or only at the
// index bits (2:0) of a register address by design.
lint_off -rule UNUSEDSIGNAL -file "*/ec_pkg.sv" -match "*Bits of function variable are not used: 'addr'*"

// The synchronizer's last stage is the block reset (asynchronous use) and
// each stage is data to the next (synchronous use): that is its purpose.
lint_off -rule SYNCASYNCNET -file "*/ec_rst_sync.sv" -match "*sync_q*"

// The raw reset is sampled as data only by the synchronizer's assertions
// (its assert-then-hold and release checks); no logic uses it as data.
lint_off -rule SYNCASYNCNET -file "*/echo_check.sv" -match "*rst_ni*"

// The synchronized reset is sampled only by the top level's assertions, in
// their disable iff clause; no logic uses it as data.
lint_off -rule SYNCASYNCNET -file "*/echo_check.sv" -match "*rst_sync_n*"

// Without HAS_RESET (the program banks) the wrapper keeps rst_ni and
// clear_i so that every array has one port list; that variant reads them
// only in its assertions, which the synthesis view leaves out.
lint_off -rule UNUSEDSIGNAL -file "*/ec_regarray.sv" -match "*Signal is not used: 'rst_ni'*"
lint_off -rule UNUSEDSIGNAL -file "*/ec_regarray.sv" -match "*Signal is not used: 'clear_i'*"
