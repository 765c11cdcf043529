+define+LPPS_32
+define+LPPS_NO_MCAST
+incdir+rtl
+incdir+rtl/lib
-f rtl/lpps_src.f
