+incdir+rtl
dv/unit/link/lpps_link_tb_pkg.sv
dv/unit/link/lpps_link_channel_tb.sv
