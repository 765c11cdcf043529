+define+LPPS_NO_MCAST
