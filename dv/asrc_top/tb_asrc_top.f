+incdir+rtl/include
-f rtl/top/top.f
dv/top/tb_axi_mem.sv
dv/audio/tb_audio_sink.sv
dv/asrc_top/tb_asrc_source.sv
dv/asrc_top/tb_asrc_top.sv
