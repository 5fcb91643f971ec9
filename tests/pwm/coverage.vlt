// Coverage exclusions of make coverage (rtl/pwm), one reason each. make
// coverage checks that every range still starts and ends where its reason
// says (an assertion section, a default arm) and fails otherwise.
`verilator_config

// pwm_interlock.sv: assertion-only code inside the ifndef SYNTHESIS guard: the
// checks and the registers and decodes only they read; synthesis never
// sees it.
coverage_off -file "*/pwm_interlock.sv" -lines 64-113
// pwm_timebase.sv: assertion-only code inside the ifndef SYNTHESIS guard: the
// checks and the registers and decodes only they read; synthesis never
// sees it.
coverage_off -file "*/pwm_timebase.sv" -lines 190-231
// pwm_compare.sv: assertion-only code inside the ifndef SYNTHESIS guard: the
// checks and the registers and decodes only they read; synthesis never
// sees it.
coverage_off -file "*/pwm_compare.sv" -lines 93-117
// pwm_action.sv: assertion-only code inside the ifndef SYNTHESIS guard: the
// checks and the registers and decodes only they read; synthesis never
// sees it.
coverage_off -file "*/pwm_action.sv" -lines 79-94
// pwm_deadband.sv: assertion-only code inside the ifndef SYNTHESIS guard: the
// checks and the registers and decodes only they read; synthesis never
// sees it.
coverage_off -file "*/pwm_deadband.sv" -lines 76-91
// pwm_trip.sv: assertion-only code inside the ifndef SYNTHESIS guard: the
// checks and the registers and decodes only they read; synthesis never
// sees it.
coverage_off -file "*/pwm_trip.sv" -lines 91-131
// pwm_event.sv: assertion-only code inside the ifndef SYNTHESIS guard: the
// checks and the registers and decodes only they read; synthesis never
// sees it.
coverage_off -file "*/pwm_event.sv" -lines 58-66
// pwm_regs.sv: assertion-only code inside the ifndef SYNTHESIS guard: the
// checks and the registers and decodes only they read; synthesis never
// sees it.
coverage_off -file "*/pwm_regs.sv" -lines 493-540
// pwm.sv: assertion-only code inside the ifndef SYNTHESIS guard: the
// checks and the registers and decodes only they read; synthesis never
// sees it.
coverage_off -file "*/pwm.sv" -lines 330-363
// pwm_regs.sv: the default arm of the channel read case. The channel
// offset is the word address masked to 0x01C, whose eight values the case
// lists, so the arm is unreachable; it is there so that synthesis sees a
// full case.
coverage_off -file "*/pwm_regs.sv" -lines 422-422
