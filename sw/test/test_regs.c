/* =============================================================================
 * test_regs.c : compile-time checks of the register header
 * ============================================================================= */
#include "rdn_dsp_regs.h"

/* =============================================================================
 * Address maps
 * ============================================================================= */
_Static_assert(RDN_APB_WIN_BASE(RDN_WIN_DMA) == RDN_APB_DMA_BASE, "DMA window base");
_Static_assert(RDN_APB_WIN_BASE(RDN_WIN_TDM0 + 3u) == RDN_APB_TDM_BASE(3u), "TDM port 3 base");
_Static_assert(RDN_APB_TDM_BASE(3u) + RDN_APB_WIN_SIZE == RDN_APB_DMA_BASE, "TDM windows end at DMA");
_Static_assert(RDN_APB_DMEM_BASE + RDN_APB_DMEM_SIZE == 0x80000u, "DMEM window end");
_Static_assert(RDN_APB_DMEM_SIZE == RDN_CORE_DMEM_SIZE, "DMEM windows agree");
_Static_assert(RDN_DMEM_WORDS * 8u == RDN_CORE_DMEM_SIZE, "DMEM word count");
_Static_assert(RDN_CORE_REG_ADDR(RDN_APB_CACHE_BASE + RDN_L2_END) == 0x4000200Cu, "core view of END");

/* =============================================================================
 * Register offsets
 * ============================================================================= */
_Static_assert(RDN_CTRL_WDT_STATUS == 0x050u, "WDT_STATUS offset");
_Static_assert(RDN_ERR_LOG_STATUS(15u) == 0x178u, "last log status");
_Static_assert(RDN_ERR_LOG_ADDR(15u) == 0x17Cu, "last log address");
_Static_assert(RDN_DMEM_LAST_INFO == 0x024u, "LAST_INFO offset");
_Static_assert(RDN_TDM_RX_MAP(9u) == RDN_TDM_RX_MAP1, "slot 9 map register");
_Static_assert(RDN_TDM_RX_FRAMES == 0x058u, "RX_FRAMES offset");
_Static_assert(RDN_DMA_CH(15u) + RDN_DMA_CH_FRAMES == 0x2F4u, "channel 15 FRAMES offset");
_Static_assert(RDN_DMA_CH(15u) + RDN_DMA_CH_STRIDE <= RDN_APB_WIN_SIZE, "channels fit the window");
_Static_assert(RDN_APB_WIN_BASE(RDN_WIN_ASRC) == RDN_APB_ASRC_BASE, "converter window base");
_Static_assert(RDN_ASRC_GEN_PERIOD(3u) == 0x01Cu, "last rate generator period");
_Static_assert(RDN_ASRC_CH(15u) + RDN_ASRC_CH_SAMPLES == 0x2FCu, "channel 15 SAMPLES offset");
_Static_assert(RDN_ASRC_CH(15u) + RDN_ASRC_CH_STRIDE <= RDN_APB_WIN_SIZE, "converter channels fit the window");

/* =============================================================================
 * Fields
 * ============================================================================= */
_Static_assert(RDN_TDM_CFG_SLOTS_MASK == (0xFu << RDN_TDM_CFG_SLOTS_POS), "CFG.SLOTS");
_Static_assert(RDN_TDM_CFG_TX_CH_MASK == (0xFu << RDN_TDM_CFG_TX_CH_POS), "CFG.TX_CH");
_Static_assert(RDN_TDM_MAP_MASK(15u) == 0xF0000000u, "slot 15 map field");
_Static_assert(RDN_DMA_CTRL_EP_MASK == (0x7u << RDN_DMA_CTRL_EP_POS), "CH_CTRL.EP");
_Static_assert(RDN_DMA_DESC_OWN_MASK == (1u << RDN_DMA_DESC_OWN_POS), "descriptor OWN");
_Static_assert(RDN_ERR_LOG_COUNT_MASK == (0xFFu << RDN_ERR_LOG_COUNT_POS), "log COUNT");
_Static_assert(RDN_CTRL_IRQ_PRIO_MASK(RDN_IRQ_CORE_DOORBELL) == 0x000C0000u, "doorbell priority field");
_Static_assert(RDN_CTRL_IRQ_PRIO_REG(RDN_IRQ_WDT) == RDN_CTRL_IRQ_PRIO_HI, "watchdog priority register");
_Static_assert(RDN_DMEM_INFO_SOURCE_MASK == (0x3u << RDN_DMEM_INFO_SOURCE_POS), "LAST_INFO.SOURCE");
_Static_assert(RDN_DMEM_POISON_SYND == 0x7Fu, "poison syndrome");
_Static_assert(RDN_ASRC_ST_STATE_MASK == (0x7u << RDN_ASRC_ST_STATE_POS), "CH_STATUS.STATE");
_Static_assert(RDN_ASRC_CH_OUT_SRC_MASK == (0x7u << RDN_ASRC_CH_OUT_SRC_POS), "CH_CTRL.OUT_SRC");
_Static_assert(RDN_ASRC_KI_TRK_MASK == (0x1Fu << RDN_ASRC_KI_TRK_POS), "GAIN_CFG.KI_TRK");
_Static_assert(RDN_ASRC_ERR_ADDR(15u, 63u) == 0xF3Fu, "converter error address");
_Static_assert(RDN_DMA_EP_ASRC(RDN_ASRC_GROUPS - 1u) == RDN_DMA_ENDPOINTS - 1u, "last converter endpoint");
_Static_assert(sizeof(struct rdn_dma_desc) == RDN_DMA_DESC_BYTES, "descriptor size");

int main(void)
{
    return 0;
}
