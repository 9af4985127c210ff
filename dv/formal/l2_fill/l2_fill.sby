# =============================================================================
# l2_fill.sby : L2 exactly-once fill delivery proofs
# =============================================================================
[tasks]
prove flat
prove_once flat
bmc
cover

[options]
prove: timeout 600
prove_once: timeout 300
bmc: timeout 600
cover: timeout 600
prove: mode prove
prove_once: mode prove
prove_once: depth 3
bmc: mode bmc
bmc: depth 20
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
prove_once: smtbmc yices
bmc: smtbmc boolector
cover: smtbmc boolector

[script]
read_slang -D FORMAL -I . l2_fill_formal.sv rdn_ram_free.sv rdn_l2_tags.v rdn_l2_data.v rdn_l2_mshr.v rdn_l2_cmdq.v rdn_l2_ctrl.v rdn_l2_decide.v rdn_l2.v rdn_secded_enc.v rdn_secded_dec.v --top l2_fill_formal
hierarchy -top l2_fill_formal
setundef -undriven -anyseq
prep -top l2_fill_formal
memory_map
opt -fast
flat: flatten
flat: techmap
flat: setundef -anyseq
flat: opt -fast
prove: chformal -assert -remove */cpl_grant_once */req_ready_idle */rsp_line */rsp_requested */g_id?2?.id_beats */*granted_taken
prove_once: chformal -assert -remove */*id_busy */*id_beats */alloc_free */ar_once */cpl_after_read */cpl_leave_once */rsp_requested */rsp_first */rsp_second */rsp_line */req_ready_idle

[files]
l2_fill_formal.sv
../l1_lock/rdn_ram_free.sv
../../../rtl/l2/rdn_l2_tags.v
../../../rtl/l2/rdn_l2_data.v
../../../rtl/l2/rdn_l2_mshr.v
../../../rtl/l2/rdn_l2_cmdq.v
../../../rtl/l2/rdn_l2_ctrl.v
../../../rtl/l2/rdn_l2_decide.v
../../../rtl/l2/rdn_l2.v
../../../rtl/common/rdn_secded_enc.v
../../../rtl/common/rdn_secded_dec.v
../../../rtl/include/rdn_defs.vh
../../../rtl/include/rdn_l2_regs.vh
