// Coverage exclusions of make coverage (rtl/echo_check), one reason each.
// make coverage checks that every range still starts and ends where its
// reason says (an assertion section, a default arm) and fails otherwise.
`verilator_config

// ec_alu.sv: assertion-only code inside the ifndef SYNTHESIS guard: the
// checks and the registers and decodes only they read; synthesis never
// sees it.
coverage_off -file "*/ec_alu.sv" -lines 52-65
// ec_fault_ctrl.sv: assertion-only code inside the ifndef SYNTHESIS guard: the
// checks and the registers and decodes only they read; synthesis never
// sees it.
coverage_off -file "*/ec_fault_ctrl.sv" -lines 67-104
// ec_out_ports.sv: assertion-only code inside the ifndef SYNTHESIS guard: the
// checks and the registers and decodes only they read; synthesis never
// sees it.
coverage_off -file "*/ec_out_ports.sv" -lines 95-155
// ec_pipe.sv: assertion-only code inside the ifndef SYNTHESIS guard: the
// checks and the registers and decodes only they read; synthesis never
// sees it.
coverage_off -file "*/ec_pipe.sv" -lines 241-348
// ec_prog_store.sv: assertion-only code inside the ifndef SYNTHESIS guard: the
// checks and the registers and decodes only they read; synthesis never
// sees it.
coverage_off -file "*/ec_prog_store.sv" -lines 126-202
// ec_regarray.sv: assertion-only code inside the ifndef SYNTHESIS guard: the
// checks and the registers and decodes only they read; synthesis never
// sees it.
coverage_off -file "*/ec_regarray.sv" -lines 70-114
// ec_rst_sync.sv: assertion-only code inside the ifndef SYNTHESIS guard: the
// checks and the registers and decodes only they read; synthesis never
// sees it.
coverage_off -file "*/ec_rst_sync.sv" -lines 51-97
// ec_shadow.sv: assertion-only code inside the ifndef SYNTHESIS guard: the
// checks and the registers and decodes only they read; synthesis never
// sees it.
coverage_off -file "*/ec_shadow.sv" -lines 161-187
// ec_switch_ctrl.sv: assertion-only code inside the ifndef SYNTHESIS guard: the
// checks and the registers and decodes only they read; synthesis never
// sees it.
coverage_off -file "*/ec_switch_ctrl.sv" -lines 109-161
// ec_vpc.sv: assertion-only code inside the ifndef SYNTHESIS guard: the
// checks and the registers and decodes only they read; synthesis never
// sees it.
coverage_off -file "*/ec_vpc.sv" -lines 27-38
// echo_check.sv: assertion-only code inside the ifndef SYNTHESIS guard: the
// checks and the registers and decodes only they read; synthesis never
// sees it.
coverage_off -file "*/echo_check.sv" -lines 312-381
// ec_switch_ctrl.sv: the default arm of the state case. switch_state_e
// has four values and the case lists all four, so the arm is unreachable;
// it is there so that synthesis sees a full case.
coverage_off -file "*/ec_switch_ctrl.sv" -lines 81-83
