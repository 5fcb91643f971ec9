rtl/common/cmn_pkg.sv
rtl/common/cmn_sync.sv
rtl/pwm/pwm_pkg.sv
rtl/pwm/pwm_timebase.sv
tests/common/cmn_tb_pkg.sv
tests/common/cmn_tb_watchdog.sv
tests/common/cmn_bus_if.sv
tests/pwm/top/pwm_model_pkg.sv
tests/pwm/unit/pwm_timebase/tb_pwm_timebase.sv
--top-module tb_pwm_timebase
