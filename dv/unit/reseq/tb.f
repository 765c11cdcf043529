dv/unit/reseq/tb_lpps_egress.sv
