// Lint waivers of the windowed watchdog for Verilator; each states its reason.
`verilator_config

// The package carries the specification's full set of named constants and
// types (register offsets, bits, keys, widths); benches and proofs use the
// ones the RTL does not.
lint_off -rule UNUSEDPARAM -file "*/wdog_pkg.sv"

// The registers take the command channel's busy level from wdog_cmd_cdc,
// which compares the mirror's done toggle itself; the mirror's copy of that
// toggle is not read here.
lint_off -rule UNUSEDSIGNAL -file "*/wdog_regs.sv" -match "*'snap_i'[123]*"

// A command carries 24 data bits; the byte merge works on the bus word.
lint_off -rule UNUSEDSIGNAL -file "*/wdog_regs.sv" -match "*'cmd_word'[31:24]*"

// The raw resets are sampled as data only by the reset synchronizers'
// assertion, in its disable iff clause; no logic uses them as data.
lint_off -rule SYNCASYNCNET -file "*/wdog.sv" -match "*por_ni*"
lint_off -rule SYNCASYNCNET -file "*/wdog.sv" -match "*sys_rst_raw_n*"

