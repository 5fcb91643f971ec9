rtl/common/cmn_pkg.sv
rtl/common/cmn_sync.sv
rtl/common/cmn_rst_sync.sv
rtl/pwm/pwm_pkg.sv
rtl/pwm/pwm_interlock.sv
rtl/pwm/pwm_timebase.sv
rtl/pwm/pwm_compare.sv
rtl/pwm/pwm_action.sv
rtl/pwm/pwm_deadband.sv
rtl/pwm/pwm_trip.sv
rtl/pwm/pwm_event.sv
rtl/pwm/pwm_regs.sv
rtl/pwm/pwm.sv
tests/common/cmn_tb_pkg.sv
tests/common/cmn_bus_if.sv
formal/pwm/pwm_shoot_through_check.sv
tests/pwm/top/pwm_model_pkg.sv
tests/pwm/top/pwm_tb_program_pkg.sv
tests/pwm/top/tb_pwm_top.sv
--top-module tb_pwm_top
