dv/sva/lpps_ram_chk.sv
dv/sva/lpps_fifo_chk.sv
dv/sva/lpps_rr_arb_chk.sv
dv/sva/lpps_lib_binds.sv
dv/sva/lpps_link_chk.sv
