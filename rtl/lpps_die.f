rtl/lpps_plane_csr.v
