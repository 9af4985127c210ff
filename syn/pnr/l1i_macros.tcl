# =============================================================================
# l1i_macros.tcl : placement of the L1 macros
# =============================================================================
# The five register files (tags and the check arrays of both ways) stand in
# one row above the two data SRAMs, mirrored so that their pin edges face
# right, at 17.5 um plus multiples of 24.192 um as in the converter's
# sample buffer. Placed by the macro placer, their pin edges fell at other
# offsets from the tracks, and the wires of the tie cells on the unused
# pins of the tag file touched those of their neighbours.

set pitch   24.192
set first   17.5
set width   8.36
set y       101.808

set files {
  {u_tags.g_macros.g_tile_row\[0\].g_tile\[0\].g_m.u_macro}
  {g_way\[0\].u_check.g_macros.g_tile_row\[0\].g_tile\[0\].g_m.u_macro}
  {g_way\[0\].u_check.g_macros.g_tile_row\[1\].g_tile\[0\].g_m.u_macro}
  {g_way\[1\].u_check.g_macros.g_tile_row\[0\].g_tile\[0\].g_m.u_macro}
  {g_way\[1\].u_check.g_macros.g_tile_row\[1\].g_tile\[0\].g_m.u_macro}
}
for {set column 0} {$column < [llength $files]} {incr column} {
  set x [expr {$first + $column * $pitch - $width}]
  place_macro -macro_name [lindex $files $column] -location [list [format %.3f $x] $y] -orientation MY
}

# data SRAMs where the macro placer put them
place_macro -macro_name {g_way\[0\].u_data.g_macros.g_tile_row\[0\].g_tile\[0\].g_m.u_macro} \
  -location {70.435 1.224} -orientation MX
place_macro -macro_name {g_way\[1\].u_data.g_macros.g_tile_row\[0\].g_tile\[0\].g_m.u_macro} \
  -location {18.322 1.224} -orientation R180
