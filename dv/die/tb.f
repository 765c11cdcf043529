+define+LPPS_TB_DIE
+incdir+dv/top
+incdir+dv/die
dv/top/lpps_tb_pkg.sv
dv/unit/link/lpps_link_tb_pkg.sv
dv/top/lpps_tb_taps.sv
dv/die/lpps_die_phy.sv
dv/die/lpps_die_ram_tap.sv
dv/die/lpps_die_tb.sv
dv/top/lpps_tb_idle.sv
