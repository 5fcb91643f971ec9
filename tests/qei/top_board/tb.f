+define+QEI_TB_BOARD_CFG
-f tests/qei/top/tb.f
