+incdir+rtl/include
rtl/div/rdn_divsqrt_step.v
rtl/div/rdn_divsqrt.v
