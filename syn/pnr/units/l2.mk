# =============================================================================
# l2.mk : layout settings of the L2 body
# =============================================================================

# The pins of the L2 units cut out of the body are ports here, some 2,700
# bits, so the die is sized for its edges, as for the top.
export CORE_UTILIZATION =
export DIE_AREA         = 0 0 59.94 59.94
export CORE_AREA        = 1.026 1.08 58.914 58.86
