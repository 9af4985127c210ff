# =============================================================================
# l2_sets.mk : layout settings of the L2 line state
# =============================================================================

# A die of fixed size holds the four register files in one row.
export CORE_UTILIZATION    =
export DIE_AREA            = 0 0 110.16 110.16
export CORE_AREA           = 1.026 1.08 109.134 109.08
export MACRO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))l2_sets_macros.tcl
