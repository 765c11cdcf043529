+define+LPPS_LAYOUT
+define+LPPS_NO_DRAIN
-f rtl/lpps_port_die.f
