# =============================================================================
# l2_sets_macros.tcl : placement of the L2 line state register files
# =============================================================================
# The four register files stand in one row, mirrored so that their pin edges
# face right, at 17.5 um plus multiples of 24.192 um as in the converter's
# sample buffer. Placed by the macro placer, their pin edges fell at other
# offsets from the tracks and extraction found wires that touched.

set pitch   24.192
set first   17.5
set width   8.36
set y       13.248

for {set row 0} {$row < 4} {incr row} {
  set x [expr {$first + $row * $pitch - $width}]
  place_macro -macro_name "u_state.u_ram.g_macros.g_tile_row\\\[$row\\\].g_tile\\\[0\\\].g_m.u_macro" \
    -location [list [format %.3f $x] $y] -orientation MY
}
