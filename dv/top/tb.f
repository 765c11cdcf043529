+incdir+dv/top
dv/top/lpps_tb_pkg.sv
dv/top/lpps_tb_taps.sv
dv/top/lpps_tb.sv
dv/top/lpps_tb_idle.sv
