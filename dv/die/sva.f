-f dv/sva/lpps_sva.f
dv/sva/lpps_link_chk.sv
-f dv/sva/lpps_port_die_sva.f
