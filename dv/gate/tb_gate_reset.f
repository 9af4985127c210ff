+incdir+rtl/include
-f rtl/top/top.f
-f dv/gate/gate_reset_tb.f
