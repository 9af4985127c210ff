# =============================================================================
# asrc_buf.mk : layout settings of the converter's sample buffer
# =============================================================================

# A die of fixed size holds the eight register files in one row.
export CORE_UTILIZATION    =
export DIE_AREA            = 0 0 200.88 60.48
export CORE_AREA           = 1.026 1.08 199.854 59.4
export MACRO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))asrc_buf_macros.tcl
