+define+LPPS_NO_FLOWSTATS
+incdir+rtl
-f rtl/lpps_src.f
