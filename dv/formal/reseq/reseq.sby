[tasks]
order
stop

[options]
order: mode bmc
order: depth 11
stop: mode prove

[engines]
order: abc bmc3
stop: abc pdr

[script]
order: read_slang -I . --top lpps_reseq_formal lpps_ram_1r1w.v lpps_secded_enc.v lpps_secded_dec.v lpps_ecc_table.v lpps_reseq_lists.v lpps_reseq_formal.sv
stop: read_slang -I . -G ORDER_CHECKS=0 --top lpps_reseq_formal lpps_ram_1r1w.v lpps_secded_enc.v lpps_secded_dec.v lpps_ecc_table.v lpps_reseq_lists.v lpps_reseq_formal.sv
prep -top lpps_reseq_formal
flatten
memory_map
opt -full
techmap
opt -fast
setundef -anyseq

[files]
../../../rtl/lpps_defs.vh
../../../rtl/lib/lpps_macro_select.vh
../../../rtl/lib/lpps_ram_1r1w.v
../../../rtl/lib/lpps_secded_enc.v
../../../rtl/lib/lpps_secded_dec.v
../../../rtl/lib/lpps_ecc_table.v
../../../rtl/lpps_reseq_lists.v
lpps_reseq_formal.sv
