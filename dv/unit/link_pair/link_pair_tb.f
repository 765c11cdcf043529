-f rtl/lpps_link.f
-f dv/sva/lpps_link_sva.f
dv/unit/link_pair/tb_lpps_link_pair.sv
