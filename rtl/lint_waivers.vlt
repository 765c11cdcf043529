`verilator_config
// lpps_ing: PORT_INDEX is in the fixed port list but the ingress needs no port number
lint_off -rule UNUSEDPARAM -file "*rtl/lpps_ing.v" -match "*PORT_INDEX*"
// The egress units take PORT_INDEX like every per-port unit, for the bound checkers only
lint_off -rule UNUSEDPARAM -file "*rtl/lpps_reasm.v" -match "*PORT_INDEX*"
lint_off -rule UNUSEDPARAM -file "*rtl/lpps_reseq.v" -match "*PORT_INDEX*"
// lpps_ibuf takes LMAX with the common unit parameters, but none of its structures depend on it
lint_off -rule UNUSEDPARAM -file "*rtl/lpps_ibuf.v" -match "*LMAX*"
// lpps_csr: APB4 protection attributes are ignored, every register is open to every access type
lint_off -rule UNUSEDSIGNAL -file "*rtl/lpps_csr.v" -match "*s_apb_pprot*"
// lpps_csr: PWDATA bits 31:28 fall in no writable register field
lint_off -rule UNUSEDSIGNAL -file "*rtl/lpps_csr.v" -match "*s_apb_pwdata*"
// The egress side tables report errors with their own addresses, so the table's read address output stays open
lint_off -rule PINCONNECTEMPTY -file "*rtl/lpps_reasm.v" -match "*rd_err_addr*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/lpps_reasm_free.v" -match "*rd_err_addr*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/lpps_reseq_lists.v" -match "*rd_err_addr*"
// lpps_isch: the lane inputs and take counts serve the die build's live crosspoint room only
lint_off -rule UNUSEDSIGNAL -file "*rtl/lpps_isch.v" -match "*s_lane_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lpps_isch.v" -match "*s_take*"
