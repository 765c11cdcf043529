dv/unit/lib/tb_lpps_fifo.sv
