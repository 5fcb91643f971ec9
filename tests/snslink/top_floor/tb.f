+define+SNSLINK_TB_FLOOR_CFG
-f tests/snslink/top/tb.f
