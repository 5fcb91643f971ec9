rtl/common/cmn_pkg.sv
rtl/pwm/pwm_pkg.sv
rtl/pwm/pwm_deadband.sv
tests/common/cmn_tb_pkg.sv
tests/common/cmn_tb_watchdog.sv
tests/common/cmn_bus_if.sv
tests/pwm/top/pwm_model_pkg.sv
tests/pwm/unit/pwm_deadband/tb_pwm_deadband.sv
--top-module tb_pwm_deadband
