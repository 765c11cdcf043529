rtl/lib/lpps_crc32c.v
rtl/lpps_link_tx_store.v
rtl/lpps_link_tx_frame.v
rtl/lpps_link_tx.v
rtl/lpps_link_rx_frame.v
rtl/lpps_link_rx_align.v
rtl/lpps_link_rx.v
rtl/lpps_lane_group.v
rtl/lpps_plane_csr.v
rtl/lpps_plane_die.v
rtl/lpps_port_die_plane.v
rtl/lpps_port_die.v
