+define+LPPS_LAYOUT
+define+LPPS_NO_DRAIN
+incdir+rtl
+incdir+rtl/lib
-f rtl/lpps_src.f
