`verilator_config
// The bench clocks, resets and clock stops take their delays from
// variables (random ratio, jitter, stop times); every such delay is at
// least one time unit, so no zero-delay scheduling is needed.
lint_off -rule ZERODLY -file "*tests/wdog/common/wdog_tb_clk_*.sv"
