# =============================================================================
# slotmap.sby : slot map after resync, bounded check
# =============================================================================
[options]
mode bmc
depth 64

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -I. slotmap_formal.sv rdn_tdm_serial.v
prep -top slotmap_formal
# out-of-range selects never occur, so their x fill becomes a free value
techmap t:$shiftx t:$bmux
setundef -anyseq

[files]
slotmap_formal.sv
../../../rtl/tdm/rdn_tdm_serial.v
../../../rtl/include/rdn_tdm_regs.vh
