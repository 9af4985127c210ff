// =============================================================================
// slow_bus.s : branch program under heavy AXI backpressure and latency
// =============================================================================
// plusargs: +axi_ready_pct=25 +axi_valid_pct=35 +axi_latency_max=120
.include "branch.s"
