+incdir+rtl/include
+incdir+dv/system
-f rtl/top/top.f
dv/top/tb_axi_mem.sv
dv/top/tb_tdm_codec.sv
dv/audio/tb_audio_sink.sv
dv/system/tb_system.sv
