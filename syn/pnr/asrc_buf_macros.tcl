# =============================================================================
# asrc_buf_macros.tcl : placement of the sample buffer's register files
# =============================================================================
# The register files stand in one row, mirrored so that their pin edges face
# right, each into a channel of 15.8 um before the back of the next one.
# The pin edges sit at 17.5 um plus multiples of 24.192 um, which keeps
# every edge at the same offset from the M4 and M5 tracks and from the
# sites. Placed by the macro placer, the edges fell at other offsets, and
# the router extended the pins of some macros into the 24 nm gap before
# their M4 power rails.

set pitch   24.192
set first   17.5
set width   8.36
set y       13.248

for {set row 0} {$row < 8} {incr row} {
  set x [expr {$first + $row * $pitch - $width}]
  place_macro -macro_name "u_ram.g_macros.g_tile_row\\\[$row\\\].g_tile\\\[0\\\].g_m.u_macro" \
    -location [list [format %.3f $x] $y] -orientation MY
}
