# =============================================================================
# top.mk : layout settings of the subsystem's own logic
# =============================================================================

# The pins of every unit cut out of the top are ports here, some 12,200
# bits, and the die is sized for them to take about half the pin tracks
# on its edges.
export CORE_UTILIZATION =
export DIE_AREA         = 0 0 179.82 179.82
export CORE_AREA        = 1.026 1.08 178.794 178.74
