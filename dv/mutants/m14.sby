# =============================================================================
# m14.sby : equivalence proof of DMA mover fault m14
# =============================================================================
# Run by scripts/mutants.py in the copy that holds the fault, with the
# unchanged mover under gold/. The fault resets aw_done_reg to one. The mover
# reads it only while drain_go_reg is set, which resets low, and every drain
# start loads it with zero. The frame buffer, sink and check bit coders are
# read from the DMA's file list. The movers' arrays are read as registers so
# that every register can be exposed, and each mover is cut from its frame
# buffer, which the miter holds once for both. The miter compares every
# output, buffer input and register but aw_done_reg from the cycle after
# reset, and aw_done_reg while a drain runs, which k-induction proves at
# depth 1.

[options]
mode prove
depth 1
timeout 1200

[engines]
smtbmc yices

[script]
read_verilog -I. rdn_dma_buf.v rdn_dma_sink.v rdn_secded7_enc.v rdn_secded7_dec.v
read_verilog -mem2reg -I. rdn_dma_mover_gold.v
hierarchy -check
rename rdn_dma_mover rdn_dma_mover_gold
read_verilog -mem2reg -I. rdn_dma_mover.v
hierarchy -check
proc
flatten rdn_dma_mover_gold/u_sink rdn_dma_mover/u_sink
expose -evert rdn_dma_mover_gold/u_buf rdn_dma_mover/u_buf
opt_clean
expose -dff -shared rdn_dma_mover_gold/w:* rdn_dma_mover/w:* %u w:aw_done_reg %d
miter -equiv -flatten -make_outputs rdn_dma_mover_gold rdn_dma_mover m14_equiv
expose m14_equiv/w:gold.drain_go_reg m14_equiv/w:gold.aw_done_reg m14_equiv/w:gate.aw_done_reg
read_verilog -formal -sv m14_miter.sv
prep -flatten -top m14_miter

[files]
rdn_defs.vh rtl/include/rdn_defs.vh
rdn_dma_regs.vh rtl/include/rdn_dma_regs.vh
rdn_dma_mover_gold.v gold/rtl/dma/rdn_dma_mover.v
rdn_dma_mover.v rtl/dma/rdn_dma_mover.v
rdn_dma_buf.v rtl/dma/rdn_dma_buf.v
rdn_dma_sink.v rtl/dma/rdn_dma_sink.v
rdn_secded7_enc.v rtl/common/rdn_secded7_enc.v
rdn_secded7_dec.v rtl/common/rdn_secded7_dec.v
m14_miter.sv dv/mutants/m14_miter.sv
