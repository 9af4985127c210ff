# =============================================================================
# cts_hold.tcl : hold repair without the buffer limit
# =============================================================================
# The output pins of the subsystem must hold for 10 % of the period, which
# takes more delay cells than the flow's own repair may add (a fifth of the
# design). The repair is run again here without that limit, and the new
# cells are legalized before the clock tree result is written.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
