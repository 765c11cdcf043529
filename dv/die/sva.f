-f dv/sva/lpps_sva.f
dv/sva/lpps_link_chk.sv
