+incdir+rtl/include
+incdir+rtl/core
-f rtl/common/common.f
rtl/common/rdn_frame_fifo.v
rtl/ctrl/rdn_ctrl_core.v
rtl/ctrl/rdn_ctrl_irq.v
rtl/ctrl/rdn_ctrl_err.v
rtl/ctrl/rdn_ctrl.v
rtl/fetch/rdn_fetch_btb.v
rtl/fetch/rdn_fetch_align.v
rtl/fetch/rdn_l1i_fill.v
rtl/fetch/rdn_l1i_cmd.v
rtl/fetch/rdn_l1i.v
rtl/fetch/rdn_fetch.v
rtl/exec/rdn_alu.v
rtl/exec/rdn_mac_alu.v
rtl/exec/rdn_agu.v
rtl/exec/rdn_lsu_fwd.v
rtl/exec/rdn_lsu_sb.v
rtl/exec/rdn_lsu_slot.v
rtl/exec/rdn_lsu.v
rtl/core/rdn_decode.v
rtl/core/rdn_regfile.v
rtl/core/rdn_branch.v
rtl/core/rdn_commit.v
rtl/core/rdn_issue_lock.v
rtl/core/rdn_issue_steer.v
rtl/core/rdn_issue_stages.v
rtl/core/rdn_issue_bundle.v
rtl/core/rdn_issue_exc.v
rtl/core/rdn_issue.v
rtl/core/rdn_core.v
rtl/l2/rdn_l2_tags.v
rtl/l2/rdn_l2_data.v
rtl/l2/rdn_l2_state.v
rtl/l2/rdn_l2_sets.v
rtl/l2/rdn_l2_mshr.v
rtl/l2/rdn_l2_cmdq.v
rtl/l2/rdn_l2_ctrl.v
rtl/l2/rdn_l2_decide.v
rtl/l2/rdn_l2_events.v
rtl/l2/rdn_l2_front.v
rtl/l2/rdn_l2_lookup.v
rtl/l2/rdn_l2_read.v
rtl/l2/rdn_l2.v
rtl/axi/rdn_axi_slice.v
rtl/axi/rdn_axi_master.v
rtl/dmem/rdn_dmem_bank.v
rtl/dmem/rdn_dmem_errq.v
rtl/dmem/rdn_dmem_init.v
rtl/dmem/rdn_dmem_csr.v
rtl/dmem/rdn_dmem_arb.v
rtl/dmem/rdn_dmem.v
rtl/tdm/rdn_tdm_bclk_div.v
rtl/tdm/rdn_tdm_serial.v
rtl/tdm/rdn_tdm_reset_sync.v
rtl/tdm/rdn_tdm_core.v
rtl/tdm/rdn_tdm_port.v
rtl/dma/rdn_dma_buf.v
rtl/dma/rdn_dma_sink.v
rtl/dma/rdn_dma_mover.v
rtl/dma/rdn_dma_csr.v
rtl/dma/rdn_dma_port.v
rtl/dma/rdn_dma_desc.v
rtl/dma/rdn_dma_sched.v
rtl/dma/rdn_dma_errq.v
rtl/dma/rdn_dma.v
rtl/div/rdn_divsqrt_step.v
rtl/div/rdn_divsqrt.v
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
rtl/top/rdn_dsp_top.v
