+incdir+rtl/include
-f rtl/div/div.f
dv/div/rdn_divsqrt_sva.sv
dv/div/tb_divsqrt.sv
