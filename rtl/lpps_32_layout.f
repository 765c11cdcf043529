+define+LPPS_32
+define+LPPS_LAYOUT
+incdir+rtl
+incdir+rtl/lib
-f rtl/lpps_src.f
