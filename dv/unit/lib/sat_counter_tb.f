dv/unit/lib/tb_lpps_sat_counter.sv
