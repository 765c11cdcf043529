-f rtl/lpps.f
-f rtl/lpps_die.f
rtl/lpps_port_die_plane.v
rtl/lpps_port_die.v
