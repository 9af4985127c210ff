+incdir+rtl/include
-f rtl/common/common.f
rtl/ctrl/rdn_ctrl_core.v
rtl/ctrl/rdn_ctrl_irq.v
rtl/ctrl/rdn_ctrl_err.v
rtl/ctrl/rdn_ctrl.v
