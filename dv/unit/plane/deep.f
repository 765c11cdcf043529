+define+LPPS_TB_XP_CELLS=11
+define+LPPS_TB_DEEP
