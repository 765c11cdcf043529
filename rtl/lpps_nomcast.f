+define+LPPS_NO_MCAST
+incdir+rtl
-f rtl/lpps_src.f
