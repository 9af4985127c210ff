# =============================================================================
# fifo.sby : frame FIFO proof, no drop and no duplicate, k-induction
# =============================================================================
[tasks]
prove
cover

[options]
multiclock on
prove: timeout 120
cover: timeout 480
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 36

[engines]
smtbmc yices

[script]
read_rtlil rdn_step_delay.il
read_slang -D FORMAL fifo_formal.sv rdn_sync_skew.sv rdn_frame_fifo.v rdn_secded7_enc.v rdn_secded7_dec.v
prep -top fifo_formal

[files]
rdn_step_delay.il
fifo_formal.sv
rdn_sync_skew.sv
../../../rtl/common/rdn_frame_fifo.v
../../../rtl/common/rdn_secded7_enc.v
../../../rtl/common/rdn_secded7_dec.v
