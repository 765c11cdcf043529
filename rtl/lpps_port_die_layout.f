+define+LPPS_LAYOUT
-f rtl/lpps_port_die.f
