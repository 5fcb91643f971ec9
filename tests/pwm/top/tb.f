-f rtl/pwm/pwm.f
tests/common/cmn_tb_pkg.sv
tests/common/cmn_bus_if.sv
formal/pwm/pwm_shoot_through_check.sv
formal/pwm/pwm_top_formal_pkg.sv
tests/pwm/top/pwm_model_pkg.sv
tests/pwm/top/pwm_tb_program_pkg.sv
tests/pwm/top/tb_pwm_top.sv
--top-module tb_pwm_top
