# =============================================================================
# fifo.sby : frame FIFO proof, no drop and no duplicate
# =============================================================================
[tasks]
prove
bmc

[options]
multiclock on
prove: mode prove
bmc: mode bmc
bmc: depth 40

[engines]
prove: abc pdr
bmc: smtbmc bitwuzla

[script]
read_slang -D FORMAL fifo_formal.sv rdn_sync_skew.sv rdn_frame_fifo.v rdn_parity.v
prep -top fifo_formal

[files]
fifo_formal.sv
rdn_sync_skew.sv
../../../rtl/common/rdn_frame_fifo.v
../../../rtl/common/rdn_parity.v
