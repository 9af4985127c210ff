# =============================================================================
# m35.sby : equivalence proof of converter fault m35
# =============================================================================
# Run by scripts/mutants.py in the copy that holds the fault, with the
# unchanged lane under gold/. Both lanes start with a reset cycle and take
# the same inputs. Every control output must match in every later cycle, and
# each bus wherever its strobe is high.

[options]
mode prove
timeout 3000

[engines]
abc pdr

[script]
read_verilog -I. rdn_asrc_lane_gold.v
rename rdn_asrc_lane rdn_asrc_lane_gold
read_verilog -I. rdn_asrc_lane.v rdn_asrc_mac.v rdn_asrc_coef.v rdn_asrc_add.v
read_verilog -formal -sv m35_miter.sv
prep -flatten -top m35_miter

[files]
rdn_asrc_regs.vh rtl/include/rdn_asrc_regs.vh
rdn_asrc_lane_gold.v gold/rtl/asrc/rdn_asrc_lane.v
rdn_asrc_lane.v rtl/asrc/rdn_asrc_lane.v
rdn_asrc_mac.v rtl/asrc/rdn_asrc_mac.v
rdn_asrc_coef.v rtl/asrc/rdn_asrc_coef.v
rdn_asrc_add.v rtl/asrc/rdn_asrc_add.v
m35_miter.sv dv/mutants/m35_miter.sv
