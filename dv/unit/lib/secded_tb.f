dv/unit/lib/tb_lpps_secded.sv
