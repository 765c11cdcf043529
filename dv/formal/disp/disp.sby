[tasks]
lmax7
lmax6
lmax7_k8

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
lmax7: read_slang -I . -G LMAX=7 --top lpps_disp_formal lpps_disp.v lpps_disp_formal.sv
lmax6: read_slang -I . -G LMAX=6 --top lpps_disp_formal lpps_disp.v lpps_disp_formal.sv
lmax7_k8: read_slang -I . -D LPPS_32 -G LMAX=7 -G NUM_PLANES=8 --top lpps_disp_formal lpps_disp.v lpps_disp_formal.sv
prep -top lpps_disp_formal
flatten
memory_map
opt -fast

[files]
../../../rtl/lpps_defs.vh
../../../rtl/lpps_disp.v
lpps_disp_formal.sv
