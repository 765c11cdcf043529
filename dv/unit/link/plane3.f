+define+LPPS_TB_LINK_PLANE=3
