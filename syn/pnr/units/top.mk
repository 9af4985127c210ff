# =============================================================================
# top.mk : layout settings of the subsystem's own logic
# =============================================================================

# The pins of every unit cut out of the top are ports here, some 12,200
# bits, and the die holds them at under half the pin tracks. It is also
# large enough for the 32 register files in four rows of eight.
export CORE_UTILIZATION    =
export DIE_AREA            = 0 0 215.46 215.46
export CORE_AREA           = 1.026 1.08 214.434 214.38
export MACRO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))top_macros.tcl
