dv/unit/ecred/lpps_ecred_tb.sv
