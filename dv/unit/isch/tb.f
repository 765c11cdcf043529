dv/unit/isch/lpps_isch_tb.sv
