+define+LPPS_32
+incdir+rtl
+incdir+rtl/lib
-f rtl/lpps_src.f
