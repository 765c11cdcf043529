+incdir+dv/unit/csr
dv/sva/lpps_csr_chk.sv
dv/unit/csr/lpps_csr_tb_pkg.sv
dv/unit/csr/lpps_csr_tb.sv
