+define+LPPS_LAYOUT
+incdir+rtl
-f rtl/lpps_src.f
