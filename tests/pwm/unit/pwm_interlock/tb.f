rtl/common/cmn_pkg.sv
rtl/pwm/pwm_pkg.sv
rtl/pwm/pwm_interlock.sv
tests/common/cmn_tb_pkg.sv
tests/common/cmn_tb_watchdog.sv
tests/common/cmn_bus_if.sv
formal/pwm/pwm_shoot_through_check.sv
tests/pwm/top/pwm_model_pkg.sv
tests/pwm/unit/pwm_interlock/tb_pwm_interlock.sv
--top-module tb_pwm_interlock
