+define+LPPS_NO_FLOWSTATS
