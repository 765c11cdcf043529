+incdir+rtl
-f rtl/lpps_src.f
