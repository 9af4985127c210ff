+incdir+rtl/include
+incdir+dv/iss
-f rtl/top/top.f
dv/iss/rdn_iss.c
dv/iss/rdn_iss_dpi.c
dv/top/tb_axi_mem.sv
dv/audio/tb_audio_source.sv
dv/audio/tb_audio_sink.sv
dv/audio/tb_audio.sv
