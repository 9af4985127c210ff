# =============================================================================
# m46.sby : equivalence proof of converter fault m46
# =============================================================================
# Run by scripts/mutants.py in the copy that holds the fault, with the
# unchanged lane under gold/. The fault resets the lane's value entries to
# ones. The lanes are paired by register name and their MAC results cut to
# one free input. The miter compares the MAC operands of every operation
# issued, and a value entry once the lane has written it. Its sequencer
# invariants show that no step reads an entry before it is written.
# Bitwuzla is used, because Yices had not ended the induction step after 14
# minutes.

[options]
mode prove
depth 1
timeout 1800

[engines]
smtbmc bitwuzla

[script]
read_verilog -I. rdn_asrc_lane_gold.v
rename rdn_asrc_lane rdn_asrc_lane_gold
read_verilog -I. rdn_asrc_lane.v rdn_asrc_mac.v rdn_asrc_coef.v rdn_asrc_hb_coef.v rdn_asrc_add.v rdn_secded7_enc.v rdn_secded7_dec.v
hierarchy -check
proc -norom
flatten rdn_asrc_lane_gold rdn_asrc_lane
memory_collect
memory_map
opt_clean
expose -dff -shared rdn_asrc_lane_gold rdn_asrc_lane %u w:value_reg* w:u_mac.* %u w:acc %u %d
miter -equiv -flatten rdn_asrc_lane_gold rdn_asrc_lane m46_pair
expose m46_pair/w:gold.value_reg* m46_pair/w:gate.value_reg*
expose m46_pair/w:gold.op_* m46_pair/w:gate.op_*
expose m46_pair/w:gold.u_mac.s?_valid_reg m46_pair/w:gate.u_mac.s?_valid_reg m46_pair/w:gold.u_mac.s?_tag_reg m46_pair/w:gate.u_mac.s?_tag_reg
expose m46_pair/w:gold.u_mac.res_valid m46_pair/w:gate.u_mac.res_valid m46_pair/w:gold.u_mac.res_tag m46_pair/w:gate.u_mac.res_tag
expose m46_pair/w:gold.state_reg m46_pair/w:gold.kind_reg m46_pair/w:gold.outer_reg m46_pair/w:gold.inner_reg m46_pair/w:gold.step_reg m46_pair/w:gold.chain_tag_reg m46_pair/w:gold.chain_left_reg m46_pair/w:gold.inflight_reg m46_pair/w:gold.stream_reg
expose -input m46_pair/w:gold.u_mac.acc m46_pair/w:gate.u_mac.acc
read_verilog -formal -sv -I. m46_miter.sv
prep -flatten -top m46_miter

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
m46_miter.sv dv/mutants/m46_miter.sv
