// =============================================================================
// reset_mclk.s : audio-domain reset alone while the core runs
// =============================================================================
// plusargs: +mclk_reset_at=100 +codecs
.include "mac.s"
