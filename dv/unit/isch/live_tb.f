dv/unit/isch/lpps_isch_tb.sv
dv/unit/isch/lpps_isch_live_tb.sv
