# =============================================================================
# l2_fill.sby : L2 exactly-once fill delivery proofs
# =============================================================================
[tasks]
prove_mshr flat
prove_answer flat
prove_request flat
prove_progress flat
prove_read flat
cover

[options]
prove_mshr: timeout 600
prove_answer: timeout 600
prove_request: timeout 600
prove_progress: timeout 600
prove_read: timeout 1500
cover: timeout 1200
prove_mshr: mode prove
prove_mshr: depth 3
prove_answer: mode prove
prove_request: mode prove
prove_request: depth 2
prove_progress: mode prove
prove_read: mode prove
cover: mode cover
cover: depth 24

[engines]
prove_mshr: smtbmc yices
prove_answer: abc pdr
prove_request: smtbmc yices
prove_progress: abc pdr
prove_read: abc pdr
cover: smtbmc boolector

[script]
read_slang -D FORMAL -I . l2_fill_formal.sv rdn_ram_free.sv rdn_ram_1r1w_free.sv rdn_l2_tags.v rdn_l2_data.v rdn_l2_state.v rdn_l2_sets.v rdn_l2_mshr.v rdn_l2_cmdq.v rdn_l2_ctrl.v rdn_l2_decide.v rdn_l2_events.v rdn_l2_front.v rdn_l2_lookup.v rdn_l2_read.v rdn_l2.v rdn_secded_enc.v rdn_secded_dec.v rdn_secded7_enc.v rdn_secded7_dec.v --top l2_fill_formal
hierarchy -top l2_fill_formal
setundef -undriven -anyseq
prep -top l2_fill_formal
memory_map
opt -fast
flat: flatten
flat: techmap
flat: setundef -anyseq
flat: opt -fast
prove_mshr: chformal -assert -remove */rsp_requested */rsp_first */rsp_second */rsp_line */req_ready_idle */*answer_* */*progress_*
prove_answer: chformal -assert -remove */* */rsp_first %d */rsp_second %d
# prove_request takes what prove_mshr and prove_answer prove in every
# reachable state as given, prove_progress takes all of these, and
# prove_read takes every other property
prove_request: chformal -assert -remove */*progress_*
prove_request: chformal -assert2assume */* */rsp_requested %d */rsp_line %d */req_ready_idle %d */*answer_* %d
prove_progress: chformal -assert -remove */*progress_read
prove_progress: chformal -assert2assume */* */progress_* %d
prove_read: chformal -assert2assume */* */*progress_read %d

[files]
l2_fill_formal.sv
../l1_lock/rdn_ram_free.sv
rdn_ram_1r1w_free.sv
../../../rtl/l2/rdn_l2_tags.v
../../../rtl/l2/rdn_l2_data.v
../../../rtl/l2/rdn_l2_state.v
../../../rtl/l2/rdn_l2_sets.v
../../../rtl/l2/rdn_l2_mshr.v
../../../rtl/l2/rdn_l2_cmdq.v
../../../rtl/l2/rdn_l2_ctrl.v
../../../rtl/l2/rdn_l2_decide.v
../../../rtl/l2/rdn_l2_events.v
../../../rtl/l2/rdn_l2_front.v
../../../rtl/l2/rdn_l2_lookup.v
../../../rtl/l2/rdn_l2_read.v
../../../rtl/l2/rdn_l2.v
../../../rtl/common/rdn_secded_enc.v
../../../rtl/common/rdn_secded_dec.v
../../../rtl/common/rdn_secded7_enc.v
../../../rtl/common/rdn_secded7_dec.v
../../../rtl/include/rdn_defs.vh
../../../rtl/include/rdn_l2_regs.vh
