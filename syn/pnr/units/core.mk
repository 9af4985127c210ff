# =============================================================================
# core.mk : layout settings of the core body
# =============================================================================

# The pins of the core units cut out of the body are ports here, some 8,400
# bits, so the die is sized for its edges, as for the top.
export CORE_UTILIZATION =
export DIE_AREA         = 0 0 119.88 119.88
export CORE_AREA        = 1.026 1.08 118.854 118.8
