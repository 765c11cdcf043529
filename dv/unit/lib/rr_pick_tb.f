dv/unit/lib/tb_lpps_rr_pick.sv
