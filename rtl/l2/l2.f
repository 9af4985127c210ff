+incdir+rtl/include
-f rtl/common/common.f
rtl/l2/rdn_l2_tags.v
rtl/l2/rdn_l2_data.v
rtl/l2/rdn_l2_state.v
rtl/l2/rdn_l2_sets.v
rtl/l2/rdn_l2_mshr.v
rtl/l2/rdn_l2_cmdq.v
rtl/l2/rdn_l2_ctrl.v
rtl/l2/rdn_l2_decide.v
rtl/l2/rdn_l2_events.v
rtl/l2/rdn_l2_front.v
rtl/l2/rdn_l2_lookup.v
rtl/l2/rdn_l2_read.v
rtl/l2/rdn_l2.v
