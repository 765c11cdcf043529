[tasks]
order

[options]
mode bmc
depth 11

[engines]
abc bmc3

[script]
read_slang -I . --top lpps_reseq_formal lpps_ram_1r1w.v lpps_secded_enc.v lpps_secded_dec.v lpps_ecc_table.v lpps_reseq_lists.v lpps_reseq_formal.sv
prep -top lpps_reseq_formal
flatten
memory_map
opt -full
techmap
opt -fast
setundef -anyseq

[files]
../../../rtl/lpps_defs.vh
../../../rtl/lib/lpps_ram_1r1w.v
../../../rtl/lib/lpps_secded_enc.v
../../../rtl/lib/lpps_secded_dec.v
../../../rtl/lib/lpps_ecc_table.v
../../../rtl/lpps_reseq_lists.v
lpps_reseq_formal.sv
