+incdir+rtl
rtl/lib/lpps_ram_sp.v
rtl/lib/lpps_ram_1r1w.v
rtl/lib/lpps_secded_enc.v
rtl/lib/lpps_secded_dec.v
rtl/lib/lpps_ecc_table.v
rtl/lib/lpps_rr_arb.v
rtl/lib/lpps_fifo.v
-f rtl/lpps_macros.f
dv/sva/lpps_ram_chk.sv
dv/sva/lpps_fifo_chk.sv
dv/sva/lpps_rr_arb_chk.sv
dv/sva/lpps_lib_binds.sv
