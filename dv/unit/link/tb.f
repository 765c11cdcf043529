+incdir+rtl
+incdir+rtl/lib
dv/unit/link/lpps_link_tb_pkg.sv
dv/unit/link/lpps_link_tb.sv
