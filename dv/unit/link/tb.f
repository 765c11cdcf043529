+incdir+rtl
+incdir+rtl/lib
rtl/lib/lpps_slot_phase.v
dv/unit/link/lpps_link_tb_pkg.sv
dv/unit/link/lpps_link_tb.sv
