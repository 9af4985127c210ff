# =============================================================================
# slotmap.sby : slot map after frame resync, k-induction proof
# =============================================================================
[tasks]
prove
cover

[options]
timeout 120
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 48

[engines]
prove: smtbmc yices
cover: smtbmc yices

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
