# =============================================================================
# l1_lock.sby : L1 lock retention proof
# =============================================================================
[tasks]
prove
bmc
cover

[options]
prove: timeout 300
bmc: timeout 600
cover: timeout 300
prove: mode prove
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
bmc: smtbmc boolector
cover: smtbmc boolector

[script]
read_slang -D FORMAL -I . l1_lock_formal.sv rdn_l1i_props.sv rdn_ram_free.sv rdn_ram_1r1w_free.sv rdn_l1i.v rdn_parity.v rdn_secded_enc.v rdn_secded_dec.v --top l1_lock_formal
hierarchy -top l1_lock_formal
setundef -undriven -anyseq
prep -top l1_lock_formal
memory_map
opt -fast
prove: chformal -assert -remove */*tag_kept */*refill_own_way */*install_tag */*install_not_locked_twice
bmc: chformal -assert -remove */*one_lock */*lock_kept */*beat_empty_way */*one_request

[files]
l1_lock_formal.sv
rdn_l1i_props.sv
rdn_ram_free.sv
rdn_ram_1r1w_free.sv
../../../rtl/fetch/rdn_l1i.v
../../../rtl/common/rdn_parity.v
../../../rtl/common/rdn_secded_enc.v
../../../rtl/common/rdn_secded_dec.v
../../../rtl/include/rdn_defs.vh
