dv/sva/lpps_port_die_chk.sv
