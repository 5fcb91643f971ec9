// Lint waivers of the SPI sensor link for Verilator; each states its reason.
`verilator_config

// The package carries the specification's full set of named constants and
// types (register offsets, codes, widths); benches and proofs use the ones
// the RTL does not.
lint_off -rule UNUSEDPARAM -file "*/snslink_pkg.sv"

// The raw reset is sampled as data only by the reset synchronizer's
// assertion, in its disable iff clause; no logic uses it as data.
lint_off -rule SYNCASYNCNET -file "*/snslink.sv" -match "*rst_ni*"

// The register structs carry their reserved bits so that they map one to
// one onto the bus words; the top uses only the fields.
lint_off -rule UNUSEDSIGNAL -file "*/snslink.sv" -match "*'ctrl'[31:3]*"
lint_off -rule UNUSEDSIGNAL -file "*/snslink.sv" -match "*'format'[31:9]*"
lint_off -rule UNUSEDSIGNAL -file "*/snslink.sv" -match "*'cs_time'[31:24]*"
lint_off -rule UNUSEDSIGNAL -file "*/snslink.sv" -match "*'frame_fmt'[31:29,15:14,7]*"
lint_off -rule UNUSEDSIGNAL -file "*/snslink.sv" -match "*'crc_cfg'[31:30,23:22,15:10,8:5]*"

