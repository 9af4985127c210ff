// =============================================================================
// rdn_tdm_regs.vh : TDM port register map and fields
// =============================================================================
`ifndef RDN_TDM_REGS_VH
`define RDN_TDM_REGS_VH

// =============================================================================
// Register offsets in the port window
// =============================================================================
`define RDN_TDM_CTRL           12'h000
`define RDN_TDM_CFG            12'h004
`define RDN_TDM_DIV            12'h008
`define RDN_TDM_TIMEOUT        12'h00C
`define RDN_TDM_RX_EN          12'h010
`define RDN_TDM_TX_EN          12'h014
`define RDN_TDM_RX_MAP0        12'h018
`define RDN_TDM_RX_MAP1        12'h01C
`define RDN_TDM_TX_MAP0        12'h020
`define RDN_TDM_TX_MAP1        12'h024
`define RDN_TDM_IRQ_EN         12'h028
`define RDN_TDM_STATUS         12'h040
`define RDN_TDM_SYNC_CNT       12'h044
`define RDN_TDM_OVF_CNT        12'h048
`define RDN_TDM_UNF_CNT        12'h04C
`define RDN_TDM_PAR_CNT        12'h050
`define RDN_TDM_PERIOD         12'h054
`define RDN_TDM_RX_FRAMES      12'h058

// =============================================================================
// CTRL
// =============================================================================
`define RDN_TDM_CTRL_RESET     0
`define RDN_TDM_CTRL_IN_RESET  1
`define RDN_TDM_CTRL_SERIAL_RESET 2

// =============================================================================
// CFG
// =============================================================================
`define RDN_TDM_CFG_MASTER     0
`define RDN_TDM_CFG_I2S        1
`define RDN_TDM_CFG_FS_DELAY   2
`define RDN_TDM_CFG_FS_SLOT    3
`define RDN_TDM_CFG_FS_LOW     4
`define RDN_TDM_CFG_BCLK_FALL  5
`define RDN_TDM_CFG_SLOTS      9:6
`define RDN_TDM_CFG_SLOT_W     11:10
`define RDN_TDM_CFG_RX_CH      15:12
`define RDN_TDM_CFG_TX_CH      19:16
`define RDN_TDM_CFG_W          20

`define RDN_TDM_SLOT_W16       2'd0
`define RDN_TDM_SLOT_W24       2'd1
`define RDN_TDM_SLOT_W32       2'd2

// =============================================================================
// STATUS and IRQ_EN (sticky bits are write-one-to-clear)
// =============================================================================
`define RDN_TDM_ST_LOCKED      0
`define RDN_TDM_ST_SYNC_ERR    8
`define RDN_TDM_ST_SYNC_LOST   9
`define RDN_TDM_ST_CLK_LOST    10
`define RDN_TDM_ST_RX_OVF      11
`define RDN_TDM_ST_TX_UNF      12
`define RDN_TDM_ST_RX_PAR      13
`define RDN_TDM_ST_TX_PAR      14
`define RDN_TDM_ST_TX_FRAME    15
`define RDN_TDM_EVENTS         15:8

// =============================================================================
// Error syndromes on the port error source
// =============================================================================
`define RDN_TDM_SYND_RX_PAR    8'h01
`define RDN_TDM_SYND_TX_PAR    8'h02
`define RDN_TDM_SYND_RX_CORR   8'h03
`define RDN_TDM_SYND_TX_CORR   8'h04
`define RDN_TDM_SYND_RX_OVF    8'h10
`define RDN_TDM_SYND_TX_UNF    8'h11
`define RDN_TDM_SYND_SYNC_ERR  8'h20
`define RDN_TDM_SYND_SYNC_LOST 8'h21
`define RDN_TDM_SYND_CLK_LOST  8'h22
`define RDN_TDM_SYND_TX_FRAME  8'h30

`endif
