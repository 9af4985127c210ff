// =============================================================================
// reset_core.s : core soft reset while loads and stores are in flight
// =============================================================================
// plusargs: +soft_reset_at=1200
.include "ldst.s"
