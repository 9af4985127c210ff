# =============================================================================
# m20.sby : equivalence proof of control unit fault m20
# =============================================================================
# Run by scripts/mutants.py in the copy that holds the fault, with the
# unchanged file under gold/. Both versions start with a reset cycle and take
# the same inputs. Every output must match in every later cycle, and rb_addr
# wherever rb_req is high, because the register bus defines it only there.

[options]
mode prove
timeout 3000

[engines]
abc pdr

[script]
read_verilog -I. rdn_ctrl_gold.v
rename rdn_ctrl rdn_ctrl_gold
read_verilog -I. rdn_ctrl.v rdn_ctrl_core.v rdn_ctrl_irq.v rdn_ctrl_err.v
read_verilog -formal -sv m20_miter.sv
prep -flatten -top m20_miter

[files]
rdn_defs.vh rtl/include/rdn_defs.vh
rdn_ctrl_regs.vh rtl/include/rdn_ctrl_regs.vh
rdn_ctrl_gold.v gold/rtl/ctrl/rdn_ctrl.v
rdn_ctrl.v rtl/ctrl/rdn_ctrl.v
rdn_ctrl_core.v rtl/ctrl/rdn_ctrl_core.v
rdn_ctrl_irq.v rtl/ctrl/rdn_ctrl_irq.v
rdn_ctrl_err.v rtl/ctrl/rdn_ctrl_err.v
m20_miter.sv dv/mutants/m20_miter.sv
