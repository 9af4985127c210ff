# =============================================================================
# top.mk : layout settings of the subsystem's own logic
# =============================================================================

# The pins of every unit cut out of the top are ports here, some 22,000
# bits, and the die is sized for them to take about half the pin tracks
# on its edges. The logic alone would fit a die a quarter of this size.
export CORE_UTILIZATION =
export DIE_AREA         = 0 0 299.97 299.97
export CORE_AREA        = 1.026 1.08 298.944 298.89
