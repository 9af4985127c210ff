.. ===========================================================================
.. top_ports.rst : rdn_dsp_top port list
.. ===========================================================================

Top-level ports
===============

The ports of ``rdn_dsp_top`` are listed below. All are synchronous to
``clk`` except where a clock is named.

=====================  =====  =====  ==============================================
Port                   Width  Dir    Description
=====================  =====  =====  ==============================================
clk                    1      in     core clock, 360 MHz
rst_n                  1      in     reset, active low, synchronized inside
mclk                   1      in     audio master clock, 49.152 MHz
mclk_rst_n             1      in     mclk-domain reset, active low, synchronized
instance_id            2      in     strapped instance ID, static
s_apb_paddr            20     in     APB4 slave
s_apb_psel             1      in
s_apb_penable          1      in
s_apb_pwrite           1      in
s_apb_pwdata           32     in
s_apb_pstrb            4      in
s_apb_pprot            3      in
s_apb_prdata           32     out
s_apb_pready           1      out
s_apb_pslverr          1      out
m_axi_awid             4      out    AXI4 master, write address
m_axi_awaddr           32     out
m_axi_awlen            8      out
m_axi_awsize           3      out
m_axi_awburst          2      out
m_axi_awlock           1      out
m_axi_awcache          4      out
m_axi_awprot           3      out
m_axi_awvalid          1      out
m_axi_awready          1      in
m_axi_wdata            128    out    write data
m_axi_wstrb            16     out
m_axi_wlast            1      out
m_axi_wvalid           1      out
m_axi_wready           1      in
m_axi_bid              4      in     write response
m_axi_bresp            2      in
m_axi_bvalid           1      in
m_axi_bready           1      out
m_axi_arid             4      out    read address
m_axi_araddr           32     out
m_axi_arlen            8      out
m_axi_arsize           3      out
m_axi_arburst          2      out
m_axi_arlock           1      out
m_axi_arcache          4      out
m_axi_arprot           3      out
m_axi_arvalid          1      out
m_axi_arready          1      in
m_axi_rid              4      in     read data
m_axi_rdata            128    in
m_axi_rresp            2      in
m_axi_rlast            1      in
m_axi_rvalid           1      in
m_axi_rready           1      out
tdm_bclk_i             4      in     per port p in bit p
tdm_bclk_o             4      out
tdm_bclk_oe            4      out
tdm_fsync_i            4      in
tdm_fsync_o            4      out
tdm_fsync_oe           4      out
tdm_sdin               4      in
tdm_sdout              4      out
tdm_sdout_oe           4      out
irq_host               1      out    level, to the host
fault_correctable      1      out    level, to the SoC fault collector
fault_uncorrectable    1      out    level, to the SoC fault collector
=====================  =====  =====  ==============================================
