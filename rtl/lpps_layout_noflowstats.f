+define+LPPS_LAYOUT
+define+LPPS_NO_FLOWSTATS
+incdir+rtl
+incdir+rtl/lib
-f rtl/lpps_src.f
