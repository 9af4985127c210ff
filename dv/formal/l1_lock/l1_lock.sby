# =============================================================================
# l1_lock.sby : L1 lock retention proofs
# =============================================================================
[tasks]
prove
prove_refill
cover

[options]
prove: timeout 300
prove_refill: timeout 300
cover: timeout 300
prove: mode prove
prove_refill: mode prove
prove_refill: depth 4
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
prove_refill: smtbmc boolector
cover: smtbmc boolector

[script]
read_slang -D FORMAL -I . l1_lock_formal.sv rdn_l1i_props.sv rdn_ram_free.sv rdn_ram_1r1w_free.sv rdn_l1i_fill.v rdn_l1i_cmd.v rdn_l1i.v rdn_secded7_enc.v rdn_secded_enc.v rdn_secded_dec.v --top l1_lock_formal
hierarchy -top l1_lock_formal
setundef -undriven -anyseq
prep -top l1_lock_formal
memory_map
opt -fast
prove: chformal -assert -remove */* */*one_lock %d */*lock_kept %d */*beat_empty_way %d */*one_request %d
# PDR proves one_lock for every set (set_one_lock) and the other three, so
# they hold in every reachable state and the induction may take them as given
prove_refill: chformal -assert2assume */*one_lock */*lock_kept */*beat_empty_way */*one_request

[files]
l1_lock_formal.sv
rdn_l1i_props.sv
rdn_ram_free.sv
rdn_ram_1r1w_free.sv
../../../rtl/fetch/rdn_l1i_fill.v
../../../rtl/fetch/rdn_l1i_cmd.v
../../../rtl/fetch/rdn_l1i.v
../../../rtl/common/rdn_secded7_enc.v
../../../rtl/common/rdn_secded_enc.v
../../../rtl/common/rdn_secded_dec.v
../../../rtl/include/rdn_defs.vh
