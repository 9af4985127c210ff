// =============================================================================
// rdn_ctrl_regs.vh : register offsets and fields of rdn_ctrl
// =============================================================================
`ifndef RDN_CTRL_REGS_VH
`define RDN_CTRL_REGS_VH

// =============================================================================
// CTRL window (0x0000), offsets within the window
// =============================================================================
`define RDN_CTRL_ID                12'h000
`define RDN_CTRL_CORE_CTRL         12'h004
`define RDN_CTRL_BOOT_ADDR         12'h008
`define RDN_CTRL_IRQ_PENDING       12'h010
`define RDN_CTRL_IRQ_ENABLE        12'h014
`define RDN_CTRL_IRQ_CORE_MASK     12'h018
`define RDN_CTRL_IRQ_HOST_MASK     12'h01C
`define RDN_CTRL_IRQ_PRIO_LO       12'h020
`define RDN_CTRL_IRQ_PRIO_HI       12'h024
`define RDN_CTRL_IRQ_CLAIM         12'h028
`define RDN_CTRL_IRQ_STATUS        12'h02C
`define RDN_CTRL_HOST_DOORBELL     12'h030
`define RDN_CTRL_CORE_DOORBELL     12'h034
`define RDN_CTRL_WDT_LOAD          12'h040
`define RDN_CTRL_WDT_CTRL          12'h044
`define RDN_CTRL_WDT_KICK          12'h048
`define RDN_CTRL_WDT_COUNT         12'h04C
`define RDN_CTRL_WDT_STATUS        12'h050

// =============================================================================
// ERR window (0x1000), offsets within the window
// =============================================================================
`define RDN_ERR_FAULT              12'h000
`define RDN_ERR_VALID              12'h004
// one log entry per source at RDN_ERR_LOG_BASE + source * RDN_ERR_LOG_STRIDE
`define RDN_ERR_LOG_BASE           12'h100
`define RDN_ERR_LOG_STRIDE         12'h008
`define RDN_ERR_LOG_STATUS         12'h000
`define RDN_ERR_LOG_ADDR           12'h004

// =============================================================================
// Fields
// =============================================================================
`define RDN_CTRL_ID_BLOCK          16'h5244
`define RDN_CTRL_ID_VERSION        8'h01
`define RDN_CTRL_ID_BLOCK_F        31:16
`define RDN_CTRL_ID_VERSION_F      15:8
`define RDN_CTRL_ID_INSTANCE_F     1:0

`define RDN_CTRL_CORE_RUN          0
`define RDN_CTRL_CORE_SOFT_RESET   1

`define RDN_CTRL_CLAIM_VALID       31
`define RDN_CTRL_CLAIM_ID_F        4:0

`define RDN_CTRL_IRQ_STATUS_CORE   0
`define RDN_CTRL_IRQ_STATUS_HOST   1

`define RDN_CTRL_DOORBELL_RING     0

`define RDN_CTRL_WDT_ENABLE        0
`define RDN_CTRL_WDT_FIRST         0
`define RDN_CTRL_WDT_SECOND        1
`define RDN_CTRL_WDT_LOAD_RESET    32'h00FF_FFFF
`define RDN_CTRL_WDT_RESET_CYCLES  8

`define RDN_ERR_FAULT_CORR         0
`define RDN_ERR_FAULT_UNCORR       1

`define RDN_ERR_LOG_VALID          0
`define RDN_ERR_LOG_UNCORR         1
`define RDN_ERR_LOG_OVERFLOW       2
`define RDN_ERR_LOG_SYND_F         15:8
`define RDN_ERR_LOG_COUNT_F        23:16
`define RDN_ERR_COUNT_MAX          8'hFF

// =============================================================================
// Register bus
// =============================================================================
// cycles without rb_ack after which rdn_ctrl answers an error itself
`define RDN_RB_TIMEOUT_CYCLES      64

`endif
