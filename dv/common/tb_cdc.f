+incdir+rtl/include
-f rtl/common/common.f
dv/common/rdn_common_sva.sv
dv/common/rdn_common_bind.sv
dv/common/tb_cdc.sv
