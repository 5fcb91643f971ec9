+define+PWM_TB_WIDE_CFG
-f tests/pwm/top/tb.f
