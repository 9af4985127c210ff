# =============================================================================
# top_macros.tcl : placement of the half-band buffers' register files
# =============================================================================
# The 32 register files stand in four rows of eight, mirrored so that their
# pin edges face right, at the pitch of the sample buffer's row. Placed by
# the macro placer, their pin edges fell at offsets from the M4 tracks where
# the router left corner spacing faults against their power rails. The rows
# are 38.88 um apart, a multiple of the site row and of the M4 pitch.

set pitch   24.192
set first   17.5
set width   8.36
set base    13.248
set rise    38.88

set names {}
foreach inst [[ord::get_db_block] getInsts] {
  if {[[$inst getMaster] getName] eq "fakeregfile_128x64"} {
    lappend names [$inst getName]
  }
}
set names [lsort -dictionary $names]

set index 0
foreach name $names {
  set x [expr {$first + ($index % 8) * $pitch - $width}]
  set y [expr {$base + ($index / 8) * $rise}]
  place_macro -macro_name [string map {[ \\[ ] \\]} $name] \
    -location [list [format %.3f $x] [format %.3f $y]] -orientation MY
  incr index
}
