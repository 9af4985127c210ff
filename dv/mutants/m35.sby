# =============================================================================
# m35.sby : equivalence proof of converter fault m35
# =============================================================================
# Run by scripts/mutants.py in the copy that holds the fault, with the
# unchanged lane under gold/. The fault changes the reset value of the tap
# flags, which a job clears when it starts. Each lane is wrapped so that it
# shows the flags only outside L_IDLE, the write data of each buffer only
# with its request and its error fields only with err_valid. The equivalence passes
# match every other register, memory word, wire and output of the two
# wrappers by name and prove them equal by induction, from equal states and
# through resets. The flags and the wires that carry them unmasked are left
# unmatched. The script stops with an error unless every matched signal is
# proven, so PASS means the outputs are equal in every cycle.

[options]
mode prove

[engines]
smtbmc

[script]
read_verilog -I. rdn_asrc_lane_gold.v
rename rdn_asrc_lane rdn_asrc_lane_gold
read_verilog -I. rdn_asrc_lane.v rdn_asrc_mac.v rdn_asrc_coef.v rdn_asrc_hb_coef.v rdn_asrc_add.v rdn_secded7_enc.v rdn_secded7_dec.v
proc
expose rdn_asrc_lane_gold/state_reg rdn_asrc_lane_gold/bad_reg
expose rdn_asrc_lane/state_reg rdn_asrc_lane/bad_reg
read_verilog m35_wrap.v
hierarchy -check
proc
flatten m35_gold_wrap m35_gate_wrap
memory
opt_clean
equiv_make -blacklist m35_unmatched.txt m35_gold_wrap m35_gate_wrap equiv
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
m35_wrap.v dv/mutants/m35_wrap.v
m35_unmatched.txt dv/mutants/m35_unmatched.txt
