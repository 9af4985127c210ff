# =============================================================================
# asrc_buf.mk : layout settings of the converter's sample buffer
# =============================================================================

# Each of the eight register files has 210 pins on M4 along one edge of
# 33.6 um. With the default halo the columns stand so close that the router
# cannot leave the pins, so the macros get a wider halo and a larger die.
export MACRO_PLACE_HALO = 8 8
export CORE_UTILIZATION = 15
