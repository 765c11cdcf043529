+define+LPPS_CSR_TB_DIE_BUILD
