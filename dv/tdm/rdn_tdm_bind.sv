// =============================================================================
// rdn_tdm_bind.sv : TDM port and frame FIFO checks bound
// =============================================================================

bind rdn_frame_fifo rdn_frame_fifo_sva #(
    .PTR_W(FRAME_W + 1)
) u_sva (
    .wr_clk      (wr_clk),
    .wr_rst_n    (wr_rst_n),
    .wr_en       (wr_en),
    .wr_commit   (wr_commit),
    .wr_full     (wr_full),
    .wr_bin_reg  (wr_bin_reg),
    .wr_gray_reg (wr_gray_reg),
    .rd_gray_wclk(rd_gray_wclk),
    .rd_clk      (rd_clk),
    .rd_rst_n    (rd_rst_n),
    .rd_release  (rd_release),
    .rd_empty    (rd_empty),
    .rd_bin_reg  (rd_bin_reg),
    .rd_gray_reg (rd_gray_reg),
    .wr_gray_rclk(wr_gray_rclk)
);

bind rdn_tdm_core rdn_tdm_core_sva u_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .ctrl_reset_reg   (ctrl_reset_reg),
    .serial_reset_seen(serial_reset_seen),
    .started          (started),
    .running_reg      (running_reg),
    .flush_reg        (flush_reg),
    .rb_req           (rb_req),
    .rb_ack           (rb_ack),
    .rb_rdata         (rb_rdata),
    .rb_err           (rb_err),
    .m_rx_valid       (m_rx_valid),
    .m_rx_ready       (m_rx_ready),
    .m_rx_data        (m_rx_data),
    .m_rx_par         (m_rx_par),
    .m_rx_last        (m_rx_last),
    .rx_load          (rx_load),
    .rx_send_reg      (rx_send_reg),
    .rx_keep          (rx_keep),
    .rx_rd_data       (rx_rd_data),
    .s_tx_ready       (s_tx_ready)
);

bind rdn_tdm_port rdn_tdm_port_sva u_sva (
    .clk         (clk),
    .port_running(port_running),
    .tdm_sdout_oe(tdm_sdout_oe)
);

bind rdn_tdm_serial rdn_tdm_serial_sva u_sva (
    .sclk        (sclk),
    .srst_n      (srst_n),
    .acquire     (acquire),
    .cfg_fs_delay(cfg_fs_delay),
    .bit_reg     (bit_reg),
    .slot_reg    (slot_reg),
    .rx_wr_en    (rx_wr_en),
    .rx_wr_slot  (rx_wr_slot),
    .cfg_rx_map  (cfg_rx_map),
    .tx_release  (tx_release),
    .tx_empty    (tx_empty)
);
