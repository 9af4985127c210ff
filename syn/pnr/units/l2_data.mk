# =============================================================================
# l2_data.mk : layout settings of the L2 data banks
# =============================================================================

# The write data runs from the ports to the data pins of the sixteen macros
# with no register between, and must hold past their clock tree, which
# takes several delay cells on each of 512 bits. A wider channel beside the
# macros and a lower utilization leave rows for those cells next to the pins.
export MACRO_PLACE_HALO = 10 10
export CORE_UTILIZATION = 20
