// Lint waivers of qei for Verilator; each waiver states its reason.
`verilator_config

// The package carries the specification's full set of constants, types and
// helpers; benches and the register map use the ones the RTL does not.
lint_off -rule UNUSEDPARAM -file "*/qei_pkg.sv"

// Register structs keep their reserved bits so that each matches its
// 32-bit register; the reserved bits are always 0 and drive nothing.
lint_off -rule UNUSEDSIGNAL -file "*/qei.sv" -match "*'ctrl'[31:17]*"
lint_off -rule UNUSEDSIGNAL -file "*/qei.sv" -match "*'filt'[31:12]*"
lint_off -rule UNUSEDSIGNAL -file "*/qei.sv" -match "*'cap_ctrl'[31:12,7:3]*"
lint_off -rule UNUSEDSIGNAL -file "*/qei_regs.sv" -match "*'filt_merged'[31:12]*"

// The raw reset is sampled as data only by the reset synchronizer's
// assertion, in its disable iff clause; no logic uses it as data.
lint_off -rule SYNCASYNCNET -file "*/qei.sv" -match "*rst_ni*"
