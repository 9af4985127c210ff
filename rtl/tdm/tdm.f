+incdir+rtl/include
-f rtl/common/common.f
rtl/common/rdn_frame_fifo.v
rtl/tdm/rdn_tdm_bclk_div.v
rtl/tdm/rdn_tdm_serial.v
rtl/tdm/rdn_tdm_reset_sync.v
rtl/tdm/rdn_tdm_core.v
rtl/tdm/rdn_tdm_port.v
