+define+LPPS_NO_MCAST
+define+LPPS_NO_DRAIN
+define+LPPS_NO_FLOWSTATS
