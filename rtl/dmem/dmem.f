+incdir+rtl/include
-f rtl/common/common.f
rtl/dmem/rdn_dmem_bank.v
rtl/dmem/rdn_dmem_errq.v
rtl/dmem/rdn_dmem_init.v
rtl/dmem/rdn_dmem_csr.v
rtl/dmem/rdn_dmem_arb.v
rtl/dmem/rdn_dmem.v
