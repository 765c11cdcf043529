+incdir+rtl
+incdir+rtl/lib
rtl/lib/lpps_ram_1r1w.v
rtl/lib/lpps_secded_enc.v
rtl/lib/lpps_secded_dec.v
rtl/lib/lpps_crc32c.v
rtl/lpps_link_tx_store.v
rtl/lpps_link_tx_frame.v
rtl/lpps_link_tx.v
rtl/lpps_link_rx_frame.v
rtl/lpps_link_rx_align.v
rtl/lpps_link_rx.v
-f rtl/lpps_macros.f
