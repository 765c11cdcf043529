dv/unit/plane_csr/lpps_plane_csr_tb.sv
