dv/sva/lpps_ram_chk.sv
dv/sva/lpps_fifo_chk.sv
dv/sva/lpps_rr_arb_chk.sv
dv/sva/lpps_lib_binds.sv
dv/sva/lpps_ecred_chk.sv
dv/sva/lpps_isch_chk.sv
dv/sva/lpps_ing_chk.sv
dv/sva/lpps_disp_chk.sv
dv/sva/lpps_plane_chk.sv
dv/sva/lpps_csr_chk.sv
dv/sva/lpps_ibuf_chk.sv
dv/sva/lpps_reasm_chk.sv
dv/sva/lpps_reseq_chk.sv
dv/sva/lpps_reseq_lists_chk.sv
dv/sva/lpps_link_chk.sv
