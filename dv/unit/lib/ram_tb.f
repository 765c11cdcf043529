dv/unit/lib/tb_lpps_ram.sv
