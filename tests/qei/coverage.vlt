// Coverage exclusions of make coverage (rtl/qei), one reason each.
// make coverage checks that every range still starts and ends where its
// reason says (an assertion section, a default arm) and fails otherwise.
`verilator_config

// qei_input_cond.sv: assertion-only code inside the ifndef SYNTHESIS guard: the
// checks and the registers and decodes only they read; synthesis never
// sees it.
coverage_off -file "*/qei_input_cond.sv" -lines 42-80
// qei_filter.sv: assertion-only code inside the ifndef SYNTHESIS guard: the
// checks and the registers and decodes only they read; synthesis never
// sees it.
coverage_off -file "*/qei_filter.sv" -lines 45-111
// qei_decoder.sv: assertion-only code inside the ifndef SYNTHESIS guard: the
// checks and the registers and decodes only they read; synthesis never
// sees it.
coverage_off -file "*/qei_decoder.sv" -lines 108-129
// qei_counter.sv: assertion-only code inside the ifndef SYNTHESIS guard: the
// checks and the registers and decodes only they read; synthesis never
// sees it.
coverage_off -file "*/qei_counter.sv" -lines 78-118
// qei_index.sv: assertion-only code inside the ifndef SYNTHESIS guard: the
// checks and the registers and decodes only they read; synthesis never
// sees it.
coverage_off -file "*/qei_index.sv" -lines 95-112
// qei_compare.sv: assertion-only code inside the ifndef SYNTHESIS guard: the
// checks and the registers and decodes only they read; synthesis never
// sees it.
coverage_off -file "*/qei_compare.sv" -lines 86-105
// qei_unit_timer.sv: assertion-only code inside the ifndef SYNTHESIS guard: the
// checks and the registers and decodes only they read; synthesis never
// sees it.
coverage_off -file "*/qei_unit_timer.sv" -lines 57-70
// qei_capture.sv: assertion-only code inside the ifndef SYNTHESIS guard: the
// checks and the registers and decodes only they read; synthesis never
// sees it.
coverage_off -file "*/qei_capture.sv" -lines 83-101
// qei_regs.sv: assertion-only code inside the ifndef SYNTHESIS guard: the
// checks and the registers and decodes only they read; synthesis never
// sees it.
coverage_off -file "*/qei_regs.sv" -lines 286-324
// qei.sv: assertion-only code inside the ifndef SYNTHESIS guard: the
// checks and the registers and decodes only they read; synthesis never
// sees it.
coverage_off -file "*/qei.sv" -lines 266-282

// qei_regs.sv: the coverage build instruments each case item of the
// address decode, and the items call word_of(), which Verilator then flags
// as a possible side effect. word_of() is a pure shift of its argument, so
// evaluating it more than once changes nothing.
lint_off -rule SIDEEFFECT -file "*/qei_regs.sv"
