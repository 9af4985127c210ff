# =============================================================================
# l1i.mk : layout settings of the L1 instruction cache
# =============================================================================

export MACRO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))l1i_macros.tcl
