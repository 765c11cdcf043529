-f rtl/lpps_macros.f
rtl/lib/lpps_slot_phase.v
rtl/lib/lpps_reset_reg.v
rtl/lib/lpps_ram_sp.v
rtl/lib/lpps_ram_1r1w.v
rtl/lib/lpps_secded_enc.v
rtl/lib/lpps_secded_dec.v
rtl/lib/lpps_ecc_table.v
rtl/lib/lpps_rr_arb.v
rtl/lib/lpps_rr_pick.v
rtl/lib/lpps_fifo.v
rtl/lib/lpps_errlog_select.v
rtl/lib/lpps_sat_counter.v
rtl/lpps_ing_hdr.v
rtl/lpps_ing_admit.v
rtl/lpps_ing_pause.v
rtl/lpps_ing.v
rtl/lpps_ibuf_free_pool.v
rtl/lpps_ibuf_cell_store.v
rtl/lpps_ibuf_write.v
rtl/lpps_ibuf_request.v
rtl/lpps_ibuf_voq.v
rtl/lpps_ibuf_read.v
rtl/lpps_ibuf.v
rtl/lpps_disp.v
rtl/lpps_isch.v
rtl/lpps_xpoint.v
rtl/lpps_osch.v
rtl/lpps_plane.v
rtl/lpps_ecred_store.v
rtl/lpps_ecred.v
rtl/lpps_reasm_gearbox.v
rtl/lpps_reasm_free.v
rtl/lpps_reasm_errlog.v
rtl/lpps_reasm.v
rtl/lpps_reseq_lists.v
rtl/lpps_reseq_sched.v
rtl/lpps_reseq_out.v
rtl/lpps_reseq.v
rtl/lpps_csr_regs.v
rtl/lpps_csr_counters.v
rtl/lpps_csr_errlog.v
rtl/lpps_csr_flow.v
rtl/lpps_csr_link.v
rtl/lpps_csr.v
rtl/lpps_port_side.v
rtl/lpps_top.v
