+incdir+rtl
+incdir+rtl/lib
rtl/lib/lpps_slot_phase.v
-f dv/sva/lpps_link_sva.f
dv/unit/link/lpps_link_tb_pkg.sv
dv/unit/link/lpps_link_tb.sv
