// Coverage exclusions of make coverage (rtl/wdog), one reason each.
// make coverage checks that every range still starts and ends where its
// reason says (an assertion section) and fails otherwise.
`verilator_config

// wdog_counter.sv: assertion-only code inside the ifndef SYNTHESIS guard: the
// checks and the registers and decodes only they read; synthesis never
// sees it.
coverage_off -file "*/wdog_counter.sv" -lines 38-58

// wdog_key.sv: assertion-only code inside the ifndef SYNTHESIS guard: the
// checks and the registers and decodes only they read; synthesis never
// sees it.
coverage_off -file "*/wdog_key.sv" -lines 60-76

// wdog_cmd_cdc.sv: assertion-only code inside the ifndef SYNTHESIS guard: the
// checks and the registers and decodes only they read; synthesis never
// sees it.
coverage_off -file "*/wdog_cmd_cdc.sv" -lines 92-113

// wdog_snap_cdc.sv: assertion-only code inside the ifndef SYNTHESIS guard: the
// checks and the registers and decodes only they read; synthesis never
// sees it.
coverage_off -file "*/wdog_snap_cdc.sv" -lines 102-122

// wdog_core.sv: assertion-only code inside the ifndef SYNTHESIS guard: the
// checks and the registers and decodes only they read; synthesis never
// sees it.
coverage_off -file "*/wdog_core.sv" -lines 244-297

// wdog_regs.sv: assertion-only code inside the ifndef SYNTHESIS guard: the
// checks and the registers and decodes only they read; synthesis never
// sees it.
coverage_off -file "*/wdog_regs.sv" -lines 287-314

// wdog.sv: assertion-only code inside the ifndef SYNTHESIS guard: the
// checks and the registers and decodes only they read; synthesis never
// sees it.
coverage_off -file "*/wdog.sv" -lines 144-159
