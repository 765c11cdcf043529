+incdir+dv/unit/lib
+incdir+rtl
+incdir+rtl/lib
rtl/lib/lpps_ram_sp.v
rtl/lib/lpps_ram_1r1w.v
rtl/lib/lpps_secded_enc.v
rtl/lib/lpps_secded_dec.v
rtl/lib/lpps_ecc_table.v
rtl/lib/lpps_rr_arb.v
rtl/lib/lpps_rr_pick.v
rtl/lib/lpps_fifo.v
rtl/lib/lpps_crc32c.v
rtl/lib/lpps_sat_counter.v
-f rtl/lpps_macros.f
dv/sva/lpps_ram_chk.sv
dv/sva/lpps_fifo_chk.sv
dv/sva/lpps_rr_arb_chk.sv
dv/sva/lpps_lib_binds.sv
