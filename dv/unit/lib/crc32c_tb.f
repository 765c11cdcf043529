dv/unit/lib/tb_lpps_crc32c.sv
