+incdir+rtl/include
rtl/exec/rdn_alu.v
rtl/exec/rdn_mac_alu.v
rtl/exec/rdn_agu.v
rtl/exec/rdn_lsu_fwd.v
rtl/exec/rdn_lsu_sb.v
rtl/exec/rdn_lsu_slot.v
rtl/exec/rdn_lsu.v
