+incdir+rtl/include
+incdir+dv/iss
-f rtl/top/top.f
-f dv/gate/gate_fir_tb.f
