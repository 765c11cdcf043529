-f rtl/lpps.f
-f rtl/lpps_die.f
