/* =============================================================================
 * rdn_dsp_regs.h : Redondo-DSP register map for software
 * ============================================================================= */
#ifndef RDN_DSP_REGS_H
#define RDN_DSP_REGS_H

#include <stdint.h>

/* =============================================================================
 * Core data space
 * ============================================================================= */
#define RDN_CORE_DMEM_BASE                  0x00000000u
#define RDN_CORE_DMEM_SIZE                  0x00040000u
#define RDN_CORE_REG_BASE                   0x40000000u
#define RDN_CORE_REG_SIZE                   0x00010000u

/* register space address of an APB offset below 0x10000 */
#define RDN_CORE_REG_ADDR(offset)           (RDN_CORE_REG_BASE + (offset))

/* =============================================================================
 * APB space
 * ============================================================================= */
#define RDN_APB_ADDR_BITS                   20
#define RDN_APB_WIN_SIZE                    0x01000u

#define RDN_WIN_CTRL                        0u
#define RDN_WIN_ERR                         1u
#define RDN_WIN_CACHE                       2u
#define RDN_WIN_DMEM_CSR                    3u
#define RDN_WIN_TDM0                        4u
#define RDN_WIN_DMA                         8u
#define RDN_WIN_ASRC                        9u

#define RDN_APB_WIN_BASE(window)            ((window) * RDN_APB_WIN_SIZE)
#define RDN_APB_CTRL_BASE                   0x00000u
#define RDN_APB_ERR_BASE                    0x01000u
#define RDN_APB_CACHE_BASE                  0x02000u
#define RDN_APB_DMEM_CSR_BASE               0x03000u
#define RDN_APB_TDM_BASE(port)              (0x04000u + (port) * RDN_APB_WIN_SIZE)
#define RDN_APB_DMA_BASE                    0x08000u
#define RDN_APB_ASRC_BASE                   0x09000u

#define RDN_APB_DMEM_BASE                   0x40000u
#define RDN_APB_DMEM_SIZE                   0x40000u
#define RDN_APB_DMEM_ADDR(dmem_addr)        (RDN_APB_DMEM_BASE + (dmem_addr))

/* =============================================================================
 * Geometry
 * ============================================================================= */
#define RDN_TDM_PORTS                       4u
#define RDN_DMA_CHANNELS                    16u
#define RDN_DMA_ENDPOINTS                   8u
#define RDN_ERR_SOURCES                     16u
#define RDN_IRQ_SOURCES                     32u
#define RDN_DMEM_BANKS                      8u
#define RDN_DMEM_WORDS                      32768u
#define RDN_CACHE_LINE_BYTES                64u

/* =============================================================================
 * Error sources (log index in the ERR window)
 * ============================================================================= */
#define RDN_ERR_L1I_DATA                    0u
#define RDN_ERR_L1I_TAG                     1u
#define RDN_ERR_L2_DATA                     2u
#define RDN_ERR_L2_TAG                      3u
#define RDN_ERR_L2_BUS                      4u
#define RDN_ERR_DMEM_LOAD                   5u
#define RDN_ERR_DMEM_DMA                    6u
#define RDN_ERR_DMEM_SCRUB                  7u
#define RDN_ERR_TDM0                        8u
#define RDN_ERR_TDM(port)                   (RDN_ERR_TDM0 + (port))
#define RDN_ERR_DMA                         12u
#define RDN_ERR_ASRC                        13u
#define RDN_ERR_CORE                        14u
#define RDN_ERR_LOCK                        15u

/* =============================================================================
 * Interrupt sources (bit index in the IRQ registers)
 * ============================================================================= */
#define RDN_IRQ_DMA_LO                      0u
#define RDN_IRQ_DMA(channel)                (RDN_IRQ_DMA_LO + (channel))
#define RDN_IRQ_TDM_LO                      16u
#define RDN_IRQ_TDM(port)                   (RDN_IRQ_TDM_LO + (port))
#define RDN_IRQ_ASRC                        20u
#define RDN_IRQ_WDT                         21u
#define RDN_IRQ_ERR_CORR                    22u
#define RDN_IRQ_ERR_UNCORR                  23u
#define RDN_IRQ_HOST_DOORBELL               24u
#define RDN_IRQ_CORE_DOORBELL               25u

#define RDN_IRQ_BIT(source)                 (1u << (source))

/* =============================================================================
 * CTRL window: identification, core control, interrupts, watchdog
 * ============================================================================= */
#define RDN_CTRL_ID                         0x000u
#define RDN_CTRL_CORE_CTRL                  0x004u
#define RDN_CTRL_BOOT_ADDR                  0x008u
#define RDN_CTRL_IRQ_PENDING                0x010u
#define RDN_CTRL_IRQ_ENABLE                 0x014u
#define RDN_CTRL_IRQ_CORE_MASK              0x018u
#define RDN_CTRL_IRQ_HOST_MASK              0x01Cu
#define RDN_CTRL_IRQ_PRIO_LO                0x020u
#define RDN_CTRL_IRQ_PRIO_HI                0x024u
#define RDN_CTRL_IRQ_CLAIM                  0x028u
#define RDN_CTRL_IRQ_STATUS                 0x02Cu
#define RDN_CTRL_HOST_DOORBELL              0x030u
#define RDN_CTRL_CORE_DOORBELL              0x034u
#define RDN_CTRL_WDT_LOAD                   0x040u
#define RDN_CTRL_WDT_CTRL                   0x044u
#define RDN_CTRL_WDT_KICK                   0x048u
#define RDN_CTRL_WDT_COUNT                  0x04Cu
#define RDN_CTRL_WDT_STATUS                 0x050u

/* ID */
#define RDN_CTRL_ID_INSTANCE_POS            0
#define RDN_CTRL_ID_INSTANCE_MASK           0x00000003u
#define RDN_CTRL_ID_VERSION_POS             8
#define RDN_CTRL_ID_VERSION_MASK            0x0000FF00u
#define RDN_CTRL_ID_BLOCK_POS               16
#define RDN_CTRL_ID_BLOCK_MASK              0xFFFF0000u
#define RDN_CTRL_ID_BLOCK                   0x5244u
#define RDN_CTRL_ID_VERSION                 0x01u
/* bits 1:0 read the strapped instance ID */
#define RDN_CTRL_ID_RESET_VALUE             0x52440100u

/* CORE_CTRL and BOOT_ADDR */
#define RDN_CTRL_CORE_CTRL_RUN_POS          0
#define RDN_CTRL_CORE_CTRL_RUN_MASK         0x00000001u
#define RDN_CTRL_CORE_CTRL_SOFT_RESET_POS   1
#define RDN_CTRL_CORE_CTRL_SOFT_RESET_MASK  0x00000002u
#define RDN_CTRL_CORE_CTRL_RESET_VALUE      0x00000000u

#define RDN_CTRL_BOOT_ADDR_MASK             0xFFFFFFFCu
#define RDN_CTRL_BOOT_ADDR_RESET_VALUE      0x00000000u

/* IRQ priorities, two bits per source, 3 highest */
#define RDN_CTRL_IRQ_PRIO_REG(source)       ((source) < 16u ? RDN_CTRL_IRQ_PRIO_LO : RDN_CTRL_IRQ_PRIO_HI)
#define RDN_CTRL_IRQ_PRIO_POS(source)       (((source) % 16u) * 2u)
#define RDN_CTRL_IRQ_PRIO_MASK(source)      (0x3u << RDN_CTRL_IRQ_PRIO_POS(source))
#define RDN_CTRL_IRQ_PRIO_MAX               3u

/* IRQ_CLAIM and IRQ_STATUS */
#define RDN_CTRL_IRQ_CLAIM_SOURCE_POS       0
#define RDN_CTRL_IRQ_CLAIM_SOURCE_MASK      0x0000001Fu
#define RDN_CTRL_IRQ_CLAIM_VALID_POS        31
#define RDN_CTRL_IRQ_CLAIM_VALID_MASK       0x80000000u

#define RDN_CTRL_IRQ_STATUS_CORE_POS        0
#define RDN_CTRL_IRQ_STATUS_CORE_MASK       0x00000001u
#define RDN_CTRL_IRQ_STATUS_HOST_POS        1
#define RDN_CTRL_IRQ_STATUS_HOST_MASK       0x00000002u

/* doorbells */
#define RDN_CTRL_DOORBELL_RING_POS          0
#define RDN_CTRL_DOORBELL_RING_MASK         0x00000001u

/* watchdog */
#define RDN_CTRL_WDT_LOAD_RESET_VALUE       0x00FFFFFFu
#define RDN_CTRL_WDT_COUNT_RESET_VALUE      0x00FFFFFFu
#define RDN_CTRL_WDT_CTRL_ENABLE_POS        0
#define RDN_CTRL_WDT_CTRL_ENABLE_MASK       0x00000001u
#define RDN_CTRL_WDT_STATUS_FIRST_POS       0
#define RDN_CTRL_WDT_STATUS_FIRST_MASK      0x00000001u
#define RDN_CTRL_WDT_STATUS_SECOND_POS      1
#define RDN_CTRL_WDT_STATUS_SECOND_MASK     0x00000002u
#define RDN_CTRL_WDT_RESET_CYCLES           8u

/* =============================================================================
 * ERR window: fault outputs and error logs
 * ============================================================================= */
#define RDN_ERR_FAULT                       0x000u
#define RDN_ERR_VALID                       0x004u
#define RDN_ERR_LOG_BASE                    0x100u
#define RDN_ERR_LOG_STRIDE                  0x008u
#define RDN_ERR_LOG_STATUS(source)          (RDN_ERR_LOG_BASE + (source) * RDN_ERR_LOG_STRIDE)
#define RDN_ERR_LOG_ADDR(source)            (RDN_ERR_LOG_BASE + (source) * RDN_ERR_LOG_STRIDE + 0x4u)

/* FAULT */
#define RDN_ERR_FAULT_CORR_POS              0
#define RDN_ERR_FAULT_CORR_MASK             0x00000001u
#define RDN_ERR_FAULT_UNCORR_POS            1
#define RDN_ERR_FAULT_UNCORR_MASK           0x00000002u

/* VALID, one bit per source */
#define RDN_ERR_VALID_MASK                  0x0000FFFFu

/* LOG_STATUS */
#define RDN_ERR_LOG_VALID_POS               0
#define RDN_ERR_LOG_VALID_MASK              0x00000001u
#define RDN_ERR_LOG_UNCORR_POS              1
#define RDN_ERR_LOG_UNCORR_MASK             0x00000002u
#define RDN_ERR_LOG_OVERFLOW_POS            2
#define RDN_ERR_LOG_OVERFLOW_MASK           0x00000004u
#define RDN_ERR_LOG_SYND_POS                8
#define RDN_ERR_LOG_SYND_MASK               0x0000FF00u
#define RDN_ERR_LOG_COUNT_POS               16
#define RDN_ERR_LOG_COUNT_MASK              0x00FF0000u
#define RDN_ERR_LOG_COUNT_MAX               255u

/* =============================================================================
 * Cache control window
 * ============================================================================= */
#define RDN_L2_CTRL                         0x000u
#define RDN_L2_CMD                          0x004u
#define RDN_L2_START                        0x008u
#define RDN_L2_END                          0x00Cu
#define RDN_L2_STATUS                       0x010u

#define RDN_L2_CTRL_PF_EN_POS               0
#define RDN_L2_CTRL_PF_EN_MASK              0x00000001u
#define RDN_L2_CTRL_RESET_VALUE             0x00000001u

#define RDN_L2_CMD_OP_POS                   0
#define RDN_L2_CMD_OP_MASK                  0x00000003u
#define RDN_L2_CMD_FORCE_POS                4
#define RDN_L2_CMD_FORCE_MASK               0x00000010u
#define RDN_L2_OP_INV_ALL                   0u
#define RDN_L2_OP_INV_RANGE                 1u
#define RDN_L2_OP_LOCK_L2                   2u
#define RDN_L2_OP_LOCK_L1                   3u

#define RDN_L2_STATUS_BUSY_POS              0
#define RDN_L2_STATUS_BUSY_MASK             0x00000001u
#define RDN_L2_STATUS_REFUSED_POS           1
#define RDN_L2_STATUS_REFUSED_MASK          0x00000002u
#define RDN_L2_STATUS_FAILED_POS            2
#define RDN_L2_STATUS_FAILED_MASK           0x00000004u

/* syndromes on RDN_ERR_LOCK */
#define RDN_L2_SYND_LOCK_LOST               0x01u
#define RDN_L2_SYND_LOCK_REFUSED            0x02u

/* =============================================================================
 * Data memory control window
 * ============================================================================= */
#define RDN_DMEM_SCRUB_CTRL                 0x000u
#define RDN_DMEM_SCRUB_INTERVAL             0x004u
#define RDN_DMEM_SCRUB_POS                  0x008u
#define RDN_DMEM_SCRUB_PASSES               0x00Cu
#define RDN_DMEM_ECC_STATUS                 0x010u
#define RDN_DMEM_CORR_COUNT                 0x014u
#define RDN_DMEM_UNCORR_COUNT               0x018u
#define RDN_DMEM_FIXED_COUNT                0x01Cu
#define RDN_DMEM_LAST_ADDR                  0x020u
#define RDN_DMEM_LAST_INFO                  0x024u
#define RDN_DMEM_INIT_CTRL                  0x028u

#define RDN_DMEM_SCRUB_CTRL_EN_POS          0
#define RDN_DMEM_SCRUB_CTRL_EN_MASK         0x00000001u
#define RDN_DMEM_SCRUB_INTERVAL_MASK        0x0000FFFFu
#define RDN_DMEM_SCRUB_INTERVAL_RESET_VALUE 0x00000400u
#define RDN_DMEM_SCRUB_POS_MASK             0x00007FFFu

/* ECC_STATUS */
#define RDN_DMEM_ECC_CORR_POS               0
#define RDN_DMEM_ECC_CORR_MASK              0x00000001u
#define RDN_DMEM_ECC_UNCORR_POS             1
#define RDN_DMEM_ECC_UNCORR_MASK            0x00000002u
#define RDN_DMEM_ECC_POISON_POS             2
#define RDN_DMEM_ECC_POISON_MASK            0x00000004u
#define RDN_DMEM_ECC_FIX_DROP_POS           3
#define RDN_DMEM_ECC_FIX_DROP_MASK          0x00000008u
#define RDN_DMEM_ECC_EVENT_LOST_POS         4
#define RDN_DMEM_ECC_EVENT_LOST_MASK        0x00000010u

/* INIT_CTRL */
#define RDN_DMEM_INIT_START_POS             0
#define RDN_DMEM_INIT_START_MASK            0x00000001u
#define RDN_DMEM_INIT_BUSY_POS              1
#define RDN_DMEM_INIT_BUSY_MASK             0x00000002u
#define RDN_DMEM_INIT_DONE_POS              2
#define RDN_DMEM_INIT_DONE_MASK             0x00000004u

/* LAST_INFO */
#define RDN_DMEM_INFO_SYND_POS              0
#define RDN_DMEM_INFO_SYND_MASK             0x000000FFu
#define RDN_DMEM_INFO_UNCORR_POS            8
#define RDN_DMEM_INFO_UNCORR_MASK           0x00000100u
#define RDN_DMEM_INFO_POISON_POS            9
#define RDN_DMEM_INFO_POISON_MASK           0x00000200u
#define RDN_DMEM_INFO_SOURCE_POS            10
#define RDN_DMEM_INFO_SOURCE_MASK           0x00000C00u
#define RDN_DMEM_SOURCE_LOAD                0u
#define RDN_DMEM_SOURCE_DMA                 1u
#define RDN_DMEM_SOURCE_SCRUB               2u

/* syndrome of a poisoned word */
#define RDN_DMEM_POISON_SYND                0x7Fu

/* =============================================================================
 * TDM port window (one per port)
 * ============================================================================= */
#define RDN_TDM_CTRL                        0x000u
#define RDN_TDM_CFG                         0x004u
#define RDN_TDM_DIV                         0x008u
#define RDN_TDM_TIMEOUT                     0x00Cu
#define RDN_TDM_RX_EN                       0x010u
#define RDN_TDM_TX_EN                       0x014u
#define RDN_TDM_RX_MAP0                     0x018u
#define RDN_TDM_RX_MAP1                     0x01Cu
#define RDN_TDM_TX_MAP0                     0x020u
#define RDN_TDM_TX_MAP1                     0x024u
#define RDN_TDM_IRQ_EN                      0x028u
#define RDN_TDM_STATUS                      0x040u
#define RDN_TDM_SYNC_CNT                    0x044u
#define RDN_TDM_OVF_CNT                     0x048u
#define RDN_TDM_UNF_CNT                     0x04Cu
#define RDN_TDM_PAR_CNT                     0x050u
#define RDN_TDM_PERIOD                      0x054u
#define RDN_TDM_RX_FRAMES                   0x058u

/* CTRL */
#define RDN_TDM_CTRL_RESET_POS              0
#define RDN_TDM_CTRL_RESET_MASK             0x00000001u
#define RDN_TDM_CTRL_IN_RESET_POS           1
#define RDN_TDM_CTRL_IN_RESET_MASK          0x00000002u
#define RDN_TDM_CTRL_SERIAL_RESET_POS       2
#define RDN_TDM_CTRL_SERIAL_RESET_MASK      0x00000004u
/* SERIAL_RESET rises once the serial side acknowledges, at the earliest
 * 1,023 core cycles after rst_n */
#define RDN_TDM_CTRL_RESET_VALUE            0x00000003u

/* CFG */
#define RDN_TDM_CFG_MASTER_POS              0
#define RDN_TDM_CFG_MASTER_MASK             0x00000001u
#define RDN_TDM_CFG_I2S_POS                 1
#define RDN_TDM_CFG_I2S_MASK                0x00000002u
#define RDN_TDM_CFG_FS_DELAY_POS            2
#define RDN_TDM_CFG_FS_DELAY_MASK           0x00000004u
#define RDN_TDM_CFG_FS_SLOT_POS             3
#define RDN_TDM_CFG_FS_SLOT_MASK            0x00000008u
#define RDN_TDM_CFG_FS_LOW_POS              4
#define RDN_TDM_CFG_FS_LOW_MASK             0x00000010u
#define RDN_TDM_CFG_BCLK_FALL_POS           5
#define RDN_TDM_CFG_BCLK_FALL_MASK          0x00000020u
#define RDN_TDM_CFG_SLOTS_POS               6
#define RDN_TDM_CFG_SLOTS_MASK              0x000003C0u
#define RDN_TDM_CFG_SLOT_W_POS              10
#define RDN_TDM_CFG_SLOT_W_MASK             0x00000C00u
#define RDN_TDM_CFG_RX_CH_POS               12
#define RDN_TDM_CFG_RX_CH_MASK              0x0000F000u
#define RDN_TDM_CFG_TX_CH_POS               16
#define RDN_TDM_CFG_TX_CH_MASK              0x000F0000u
#define RDN_TDM_SLOT_W16                    0u
#define RDN_TDM_SLOT_W24                    1u
#define RDN_TDM_SLOT_W32                    2u

/* DIV, TIMEOUT and slot enables */
#define RDN_TDM_DIV_MASK                    0x000000FFu
#define RDN_TDM_TIMEOUT_MASK                0x00FFFFFFu
#define RDN_TDM_TIMEOUT_RESET_VALUE         0x00010000u
#define RDN_TDM_SLOT_EN_MASK                0x0000FFFFu

/* slot maps, four bits per slot, slots 0 to 7 in MAP0 */
#define RDN_TDM_RX_MAP(slot)                (RDN_TDM_RX_MAP0 + ((slot) / 8u) * 4u)
#define RDN_TDM_TX_MAP(slot)                (RDN_TDM_TX_MAP0 + ((slot) / 8u) * 4u)
#define RDN_TDM_MAP_POS(slot)               (((slot) % 8u) * 4u)
#define RDN_TDM_MAP_MASK(slot)              (0xFu << RDN_TDM_MAP_POS(slot))

/* STATUS, and IRQ_EN at the same bit positions */
#define RDN_TDM_ST_LOCKED_POS               0
#define RDN_TDM_ST_LOCKED_MASK              0x00000001u
#define RDN_TDM_ST_SYNC_ERR_POS             8
#define RDN_TDM_ST_SYNC_ERR_MASK            0x00000100u
#define RDN_TDM_ST_SYNC_LOST_POS            9
#define RDN_TDM_ST_SYNC_LOST_MASK           0x00000200u
#define RDN_TDM_ST_CLK_LOST_POS             10
#define RDN_TDM_ST_CLK_LOST_MASK            0x00000400u
#define RDN_TDM_ST_RX_OVF_POS               11
#define RDN_TDM_ST_RX_OVF_MASK              0x00000800u
#define RDN_TDM_ST_TX_UNF_POS               12
#define RDN_TDM_ST_TX_UNF_MASK              0x00001000u
#define RDN_TDM_ST_RX_PAR_POS               13
#define RDN_TDM_ST_RX_PAR_MASK              0x00002000u
#define RDN_TDM_ST_TX_PAR_POS               14
#define RDN_TDM_ST_TX_PAR_MASK              0x00004000u
#define RDN_TDM_ST_TX_FRAME_POS             15
#define RDN_TDM_ST_TX_FRAME_MASK            0x00008000u
#define RDN_TDM_ST_EVENTS_MASK              0x0000FF00u

/* counters */
#define RDN_TDM_COUNT_MASK                  0x0000FFFFu
#define RDN_TDM_PERIOD_MASK                 0x00FFFFFFu

/* syndromes on RDN_ERR_TDM(port) */
#define RDN_TDM_SYND_RX_PAR                 0x01u
#define RDN_TDM_SYND_TX_PAR                 0x02u
#define RDN_TDM_SYND_RX_CORR                0x03u
#define RDN_TDM_SYND_TX_CORR                0x04u
#define RDN_TDM_SYND_RX_OVF                 0x10u
#define RDN_TDM_SYND_TX_UNF                 0x11u
#define RDN_TDM_SYND_SYNC_ERR               0x20u
#define RDN_TDM_SYND_SYNC_LOST              0x21u
#define RDN_TDM_SYND_CLK_LOST               0x22u
#define RDN_TDM_SYND_TX_FRAME               0x30u

/* =============================================================================
 * Audio DMA window
 * ============================================================================= */
#define RDN_DMA_CH_BASE                     0x100u
#define RDN_DMA_CH_STRIDE                   0x020u
#define RDN_DMA_CH(channel)                 (RDN_DMA_CH_BASE + (channel) * RDN_DMA_CH_STRIDE)

/* offsets inside a channel block */
#define RDN_DMA_CH_CTRL                     0x00u
#define RDN_DMA_CH_RING                     0x04u
#define RDN_DMA_CH_DESC                     0x08u
#define RDN_DMA_CH_STATUS                   0x0Cu
#define RDN_DMA_CH_SUBST                    0x10u
#define RDN_DMA_CH_FRAMES                   0x14u

/* CH_CTRL */
#define RDN_DMA_CTRL_ENABLE_POS             0
#define RDN_DMA_CTRL_ENABLE_MASK            0x00000001u
#define RDN_DMA_CTRL_RESET_POS              1
#define RDN_DMA_CTRL_RESET_MASK             0x00000002u
#define RDN_DMA_CTRL_KIND_POS               2
#define RDN_DMA_CTRL_KIND_MASK              0x0000000Cu
#define RDN_DMA_CTRL_EP_POS                 4
#define RDN_DMA_CTRL_EP_MASK                0x00000070u
#define RDN_DMA_CTRL_BUF_AXI_POS            7
#define RDN_DMA_CTRL_BUF_AXI_MASK           0x00000080u
#define RDN_DMA_CTRL_WIDTH_POS              8
#define RDN_DMA_CTRL_WIDTH_MASK             0x00000F00u
#define RDN_DMA_CTRL_SRC_AXI_POS            12
#define RDN_DMA_CTRL_SRC_AXI_MASK           0x00001000u

#define RDN_DMA_KIND_RX                     0u
#define RDN_DMA_KIND_TX                     1u
#define RDN_DMA_KIND_COPY                   2u

#define RDN_DMA_EP_TDM(port)                (port)
#define RDN_DMA_EP_ASRC(group)              (4u + (group))

/* CH_RING and CH_DESC hold a 16-byte aligned DMEM address */
#define RDN_DMA_RING_ADDR_MASK              0x0003FFF0u

/* CH_STATUS */
#define RDN_DMA_ST_ACTIVE_POS               0
#define RDN_DMA_ST_ACTIVE_MASK              0x00000001u
#define RDN_DMA_ST_STARVED_POS              1
#define RDN_DMA_ST_STARVED_MASK             0x00000002u
#define RDN_DMA_ST_RESETTING_POS            2
#define RDN_DMA_ST_RESETTING_MASK           0x00000004u
#define RDN_DMA_ST_BUSY_POS                 3
#define RDN_DMA_ST_BUSY_MASK                0x00000008u
#define RDN_DMA_ST_AXI_ERR_POS              8
#define RDN_DMA_ST_AXI_ERR_MASK             0x00000100u
#define RDN_DMA_ST_DATA_ERR_POS             9
#define RDN_DMA_ST_DATA_ERR_MASK            0x00000200u
#define RDN_DMA_ST_SLIP_POS                 10
#define RDN_DMA_ST_SLIP_MASK                0x00000400u
#define RDN_DMA_ST_DONE_POS                 11
#define RDN_DMA_ST_DONE_MASK                0x00000800u

/* CH_SUBST and CH_FRAMES */
#define RDN_DMA_COUNT_MASK                  0x0000FFFFu

/* syndromes on RDN_ERR_DMA */
#define RDN_DMA_SYND_DATA                   0x01u
#define RDN_DMA_SYND_AXI                    0x02u
#define RDN_DMA_SYND_EP                     0x03u
#define RDN_DMA_SYND_CORR                   0x04u

/* =============================================================================
 * Sample-rate converter window
 * ============================================================================= */
#define RDN_ASRC_CHANNELS                   16u
#define RDN_ASRC_GROUPS                     4u
#define RDN_ASRC_GENS                       4u

#define RDN_ASRC_CTRL                       0x000u
#define RDN_ASRC_LOCK_CFG                   0x004u
#define RDN_ASRC_GAIN_CFG                   0x008u
#define RDN_ASRC_RAMP_CFG                   0x00Cu
#define RDN_ASRC_GEN_PERIOD(gen)            (0x010u + (gen) * 4u)
#define RDN_ASRC_LANE_BUSY0                 0x020u
#define RDN_ASRC_LANE_BUSY1                 0x024u
#define RDN_ASRC_CYCLES                     0x028u
#define RDN_ASRC_IRQ_SUMMARY                0x02Cu
#define RDN_ASRC_PAR_CNT                    0x030u

/* ASRC_CTRL */
#define RDN_ASRC_CTRL_GEN_EN_POS            0
#define RDN_ASRC_CTRL_GEN_EN_MASK           0x0000000Fu

/* LOCK_CFG */
#define RDN_ASRC_LOCK_COUNT_POS             0
#define RDN_ASRC_LOCK_COUNT_MASK            0x000000FFu
#define RDN_ASRC_LOCK_SH_POS                8
#define RDN_ASRC_LOCK_SH_MASK               0x00001F00u
#define RDN_ASRC_UNLOCK_SH_POS              16
#define RDN_ASRC_UNLOCK_SH_MASK             0x001F0000u

/* GAIN_CFG */
#define RDN_ASRC_KP_ACQ_POS                 0
#define RDN_ASRC_KP_ACQ_MASK                0x0000001Fu
#define RDN_ASRC_KI_ACQ_POS                 8
#define RDN_ASRC_KI_ACQ_MASK                0x00001F00u
#define RDN_ASRC_KP_TRK_POS                 16
#define RDN_ASRC_KP_TRK_MASK                0x001F0000u
#define RDN_ASRC_KI_TRK_POS                 24
#define RDN_ASRC_KI_TRK_MASK                0x1F000000u

/* RAMP_CFG */
#define RDN_ASRC_STEP_POS                   0
#define RDN_ASRC_STEP_MASK                  0x0001FFFFu

/* reset values */
#define RDN_ASRC_LOCK_CFG_RESET             0x00040A40u
#define RDN_ASRC_GAIN_CFG_RESET             0x10080602u
#define RDN_ASRC_RAMP_CFG_RESET             0x00000100u

/* channel registers */
#define RDN_ASRC_CH_BASE                    0x100u
#define RDN_ASRC_CH_STRIDE                  0x020u
#define RDN_ASRC_CH(channel)                (RDN_ASRC_CH_BASE + (channel) * RDN_ASRC_CH_STRIDE)

#define RDN_ASRC_CH_CTRL                    0x00u
#define RDN_ASRC_CH_STATUS                  0x04u
#define RDN_ASRC_CH_IRQ_EN                  0x08u
#define RDN_ASRC_CH_RATIO                   0x0Cu
#define RDN_ASRC_CH_PHASE                   0x10u
#define RDN_ASRC_CH_GAIN                    0x14u
#define RDN_ASRC_CH_COUNT                   0x18u
#define RDN_ASRC_CH_SAMPLES                 0x1Cu

/* CH_CTRL */
#define RDN_ASRC_CH_ENABLE_POS              0
#define RDN_ASRC_CH_ENABLE_MASK             0x00000001u
#define RDN_ASRC_CH_RESET_POS               1
#define RDN_ASRC_CH_RESET_MASK              0x00000002u
#define RDN_ASRC_CH_IN_SRC_POS              4
#define RDN_ASRC_CH_IN_SRC_MASK             0x00000070u
#define RDN_ASRC_CH_OUT_SRC_POS             8
#define RDN_ASRC_CH_OUT_SRC_MASK            0x00000700u

/* event sources */
#define RDN_ASRC_SRC_PORT(port)             (port)
#define RDN_ASRC_SRC_GEN(gen)               (4u + (gen))

/* CH_STATUS; CH_IRQ_EN uses the event bits 15:8 */
#define RDN_ASRC_ST_LOCKED_POS              0
#define RDN_ASRC_ST_LOCKED_MASK             0x00000001u
#define RDN_ASRC_ST_FORM_POS                1
#define RDN_ASRC_ST_FORM_MASK               0x00000002u
#define RDN_ASRC_ST_MUTED_POS               2
#define RDN_ASRC_ST_MUTED_MASK              0x00000004u
#define RDN_ASRC_ST_STATE_POS               4
#define RDN_ASRC_ST_STATE_MASK              0x00000070u
#define RDN_ASRC_ST_LOCK_POS                8
#define RDN_ASRC_ST_LOCK_MASK               0x00000100u
#define RDN_ASRC_ST_UNLOCK_POS              9
#define RDN_ASRC_ST_UNLOCK_MASK             0x00000200u
#define RDN_ASRC_ST_PAR_ERR_POS             10
#define RDN_ASRC_ST_PAR_ERR_MASK            0x00000400u
#define RDN_ASRC_ST_IN_UNF_POS              11
#define RDN_ASRC_ST_IN_UNF_MASK             0x00000800u
#define RDN_ASRC_ST_OUT_OVF_POS             12
#define RDN_ASRC_ST_OUT_OVF_MASK            0x00001000u
#define RDN_ASRC_ST_EVT_OVF_POS             13
#define RDN_ASRC_ST_EVT_OVF_MASK            0x00002000u
#define RDN_ASRC_ST_RANGE_POS               14
#define RDN_ASRC_ST_RANGE_MASK              0x00004000u
#define RDN_ASRC_ST_LOSS_POS                15
#define RDN_ASRC_ST_LOSS_MASK               0x00008000u
#define RDN_ASRC_ST_EVENTS_MASK             0x0000FF00u

/* channel states in CH_STATUS.STATE */
#define RDN_ASRC_STATE_WAIT                 0u
#define RDN_ASRC_STATE_ACQ                  1u
#define RDN_ASRC_STATE_LOCKED               2u
#define RDN_ASRC_STATE_MUTE                 3u
#define RDN_ASRC_STATE_HOLD                 4u

/* CH_GAIN and CH_COUNT */
#define RDN_ASRC_GAIN_MASK                  0x0001FFFFu
#define RDN_ASRC_UNITY                      32768u
#define RDN_ASRC_COUNT_UNLOCKS_POS          0
#define RDN_ASRC_COUNT_UNLOCKS_MASK         0x0000FFFFu
#define RDN_ASRC_COUNT_SLIPS_POS            16
#define RDN_ASRC_COUNT_SLIPS_MASK           0xFFFF0000u

/* syndromes on RDN_ERR_ASRC, address channel * 256 + entry */
#define RDN_ASRC_SYND_BUFFER                0x01u
#define RDN_ASRC_SYND_IN_FIFO               0x02u
#define RDN_ASRC_SYND_OUT_FIFO              0x03u
#define RDN_ASRC_ERR_ADDR(channel, entry)   ((channel) * 256u + (entry))

/* =============================================================================
 * DMA descriptor, four words at a 16-byte aligned DMEM address
 * ============================================================================= */
#define RDN_DMA_DESC_BYTES                  16u
#define RDN_DMA_DESC_BUFFER                 0x0u
#define RDN_DMA_DESC_CONTROL                0x4u
#define RDN_DMA_DESC_SECOND                 0x8u
#define RDN_DMA_DESC_STATUS                 0xCu

/* control word */
#define RDN_DMA_DESC_LEN_POS                0
#define RDN_DMA_DESC_LEN_MASK               0x0000FFFFu
#define RDN_DMA_DESC_WIDTH_POS              16
#define RDN_DMA_DESC_WIDTH_MASK             0x000F0000u
#define RDN_DMA_DESC_WRAP_POS               29
#define RDN_DMA_DESC_WRAP_MASK              0x20000000u
#define RDN_DMA_DESC_IRQ_POS                30
#define RDN_DMA_DESC_IRQ_MASK               0x40000000u
#define RDN_DMA_DESC_OWN_POS                31
#define RDN_DMA_DESC_OWN_MASK               0x80000000u

/* status word, written back on completion */
#define RDN_DMA_DSTAT_SUBST_POS             0
#define RDN_DMA_DSTAT_SUBST_MASK            0x0000FFFFu
#define RDN_DMA_DSTAT_SLIP_POS              28
#define RDN_DMA_DSTAT_SLIP_MASK             0x10000000u
#define RDN_DMA_DSTAT_DATA_ERR_POS          29
#define RDN_DMA_DSTAT_DATA_ERR_MASK         0x20000000u
#define RDN_DMA_DSTAT_AXI_ERR_POS           30
#define RDN_DMA_DSTAT_AXI_ERR_MASK          0x40000000u
#define RDN_DMA_DSTAT_DONE_POS              31
#define RDN_DMA_DSTAT_DONE_MASK             0x80000000u

struct rdn_dma_desc {
    uint32_t buffer;
    uint32_t control;
    uint32_t second;
    uint32_t status;
};

#endif
