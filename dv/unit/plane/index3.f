+define+LPPS_TB_PLANE_INDEX=3
