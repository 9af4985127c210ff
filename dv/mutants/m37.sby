# =============================================================================
# m37.sby : equivalence proof of converter fault m37
# =============================================================================
# Run by scripts/mutants.py in the copy that holds the fault, with the
# unchanged lane under gold/. The equivalence passes match every register,
# memory word, wire and output of the two lanes by name and prove them equal
# by induction, from equal states. The lane's op_load wire alone is left
# unmatched, because the fault changes its default, which the MAC takes only
# with op_valid. The script stops with an error unless every matched signal
# is proven, so PASS means the outputs are equal in every cycle.

[options]
mode prove

[engines]
smtbmc

[script]
read_verilog -I. rdn_asrc_lane_gold.v
rename rdn_asrc_lane gold
read_verilog -I. rdn_asrc_lane.v rdn_asrc_mac.v rdn_asrc_coef.v rdn_asrc_hb_coef.v rdn_asrc_add.v rdn_secded7_enc.v rdn_secded7_dec.v
rename rdn_asrc_lane gate
proc
flatten gold gate
memory
opt_clean
equiv_make -blacklist m37_unmatched.txt gold gate equiv
hierarchy -top equiv
equiv_simple -seq 5
equiv_induct -seq 5
equiv_status -assert
equiv_remove
opt_clean

[files]
rdn_asrc_regs.vh rtl/include/rdn_asrc_regs.vh
rdn_asrc_lane_gold.v gold/rtl/asrc/rdn_asrc_lane.v
rdn_asrc_lane.v rtl/asrc/rdn_asrc_lane.v
rdn_asrc_mac.v rtl/asrc/rdn_asrc_mac.v
rdn_asrc_coef.v rtl/asrc/rdn_asrc_coef.v
rdn_asrc_hb_coef.v rtl/asrc/rdn_asrc_hb_coef.v
rdn_asrc_add.v rtl/asrc/rdn_asrc_add.v
rdn_secded7_enc.v rtl/common/rdn_secded7_enc.v
rdn_secded7_dec.v rtl/common/rdn_secded7_dec.v
m37_unmatched.txt dv/mutants/m37_unmatched.txt
