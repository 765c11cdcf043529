+define+LPPS_NO_DRAIN
+incdir+rtl
-f rtl/lpps_src.f
