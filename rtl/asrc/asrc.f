+incdir+rtl/include
-f rtl/common/common.f
rtl/asrc/rdn_asrc_coef.v
rtl/asrc/rdn_asrc_hb_coef.v
rtl/asrc/rdn_asrc_add.v
rtl/asrc/rdn_asrc_mac.v
rtl/asrc/rdn_asrc_lane.v
rtl/asrc/rdn_asrc_buf.v
rtl/asrc/rdn_asrc_hbuf.v
rtl/asrc/rdn_asrc_div.v
rtl/asrc/rdn_asrc_loop.v
rtl/asrc/rdn_asrc_events.v
rtl/asrc/rdn_asrc_fifo.v
rtl/asrc/rdn_asrc_store.v
rtl/asrc/rdn_asrc_acq.v
rtl/asrc/rdn_asrc_track.v
rtl/asrc/rdn_asrc_seq.v
rtl/asrc/rdn_asrc_proc.v
rtl/asrc/rdn_asrc_sched.v
rtl/asrc/rdn_asrc_regs.v
rtl/asrc/rdn_asrc.v
