[tasks]
credit
loop

[options]
mode prove

[engines]
abc pdr

[script]
credit: read_slang -I . -G UNCONTENDED=0 --top lpps_xpoint_formal lpps_slot_phase.v lpps_rr_arb.v lpps_rr_pick.v lpps_isch.v lpps_xpoint.v lpps_osch.v lpps_plane.v lpps_xpoint_formal.sv
loop: read_slang -I . -G UNCONTENDED=1 --top lpps_xpoint_formal lpps_slot_phase.v lpps_rr_arb.v lpps_rr_pick.v lpps_isch.v lpps_xpoint.v lpps_osch.v lpps_plane.v lpps_xpoint_formal.sv
prep -top lpps_xpoint_formal
flatten
memory_map
opt -full
techmap
opt -fast
setundef -anyseq

[files]
../../../rtl/lpps_defs.vh
../../../rtl/lib/lpps_slot_phase.v
../../../rtl/lib/lpps_rr_arb.v
../../../rtl/lib/lpps_rr_pick.v
../../../rtl/lpps_isch.v
../../../rtl/lpps_xpoint.v
../../../rtl/lpps_osch.v
../../../rtl/lpps_plane.v
lpps_xpoint_formal.sv
