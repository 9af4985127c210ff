# =============================================================================
# synth.tcl : gatesyn run of one top with per-unit timing
# =============================================================================

lassign $argv top filelist sdc out threads libs macro_libs dont_use blackboxes units layout_units crossings

# -----------------------------------------------------------------------------
# File lists
# -----------------------------------------------------------------------------
set sources  {}
set includes {}

proc read_list {path} {
  global sources includes
  set channel [open $path r]
  set text [read $channel]
  close $channel
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    set line [string trim $line]
    if {$line eq ""} continue
    if {[regexp {^\+incdir\+(.*)$} $line -> dirs]} {
      foreach dir [split [string trimright $dirs +] +] { lappend includes $dir }
    } elseif {[regexp {^-f\s+(\S+)$} $line -> nested]} {
      read_list $nested
    } else {
      lappend sources $line
    }
  }
}

read_list $filelist

# -----------------------------------------------------------------------------
# Libraries
# -----------------------------------------------------------------------------
# Standard cells come first because the first library sets the time unit.
foreach lib $libs { read_liberty $lib }
foreach lib $macro_libs { read_liberty $lib }
set_dont_use -quiet $dont_use
set_thread_count $threads

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
set rtl_options [list -top $top]
foreach dir [lsort -unique $includes] { lappend rtl_options -include $dir }
foreach box $blackboxes { lappend rtl_options -blackbox $box }
read_rtl {*}$rtl_options {*}$sources

set_design_rules -same_polarity

# The clock mux keeps its ports because the constraints put the serial
# clocks on its output pin. The modules that are laid out apart keep theirs
# too, each built where it stands, so the netlist has the borders of the
# layout and their times can be read.
set_keep_hierarchy -in_place [concat rdn_clk_mux $layout_units]

read_sdc $sdc

# Build for 85% of each period. The reports time large nets without the
# buffers that the layout estimate counts on, and left at the full period
# the build trades every spare picosecond for area, so those reports read
# up to some 250 ps late on the core clock. At 90% single core paths still
# read up to 162 ps late, at the same area within 0.1%.
set_layout_estimate -figures {aim 0.85}
synthesize

# -----------------------------------------------------------------------------
# Results
# -----------------------------------------------------------------------------
write_netlist $out/$top.v
report_results                  > $out/results.txt
report_cell_usage -flat         > $out/cells.txt
report_design_area              > $out/area.txt
report_estimate -path_count 4   > $out/estimate.txt
report_worst_slack -as_given    > $out/worst_slack.txt
report_tns -as_given            > $out/tns.txt
report_checks -as_given -path_count 10 > $out/paths.txt

# -----------------------------------------------------------------------------
# Crossings
# -----------------------------------------------------------------------------
# The first clock of the list against every other, each way. The
# constraints bound these paths by delay limits, so a direction without a
# timed path means that a limit was lost.
set near [get_clocks [lindex $crossings 0]]
set far  [get_clocks [lrange $crossings 1 end]]
if {![llength $near] || ![llength $far]} {
  error "the crossing clocks $crossings are not all defined"
}
set channel [open $out/crossings.txt w]
close $channel
foreach {title from to} [list "from [lindex $crossings 0]" $near $far "to [lindex $crossings 0]" $far $near] {
  report_checks -as_given -path_count 20 -format end -from $from -to $to > $out/crossing_part.txt
  report_checks -as_given -from $from -to $to >> $out/crossing_part.txt
  set channel [open $out/crossing_part.txt r]
  set text [read $channel]
  close $channel
  set channel [open $out/crossings.txt a]
  puts $channel "== $title"
  puts -nonewline $channel $text
  close $channel
}
file delete $out/crossing_part.txt

# -----------------------------------------------------------------------------
# Worst path per unit
# -----------------------------------------------------------------------------
# A unit owns the paths that end in its registers and macro pins. Slacks are
# those of the netlist under ideal clocks, before the layout buffers any net.
report_checks -as_given -path_count 1000000 -format end > $out/endpoints.txt

set channel [open $out/endpoints.txt r]
set lines [split [read $channel] "\n"]
close $channel
foreach unit $units { set worst($unit) {} }
foreach line $lines {
  if {![regexp {^Endpoint (\S+), slack (\S+), from (\S+)} $line -> end slack start]} continue
  foreach unit $units {
    if {![string match $unit $end]} continue
    if {$worst($unit) eq {} || $slack < [lindex $worst($unit) 0]} {
      set worst($unit) [list $slack $start $end]
    }
  }
}

set summary [open $out/units.txt w]
puts $summary [format "%-22s %10s %6s  %s" unit slack depth "start -> end"]
foreach unit $units {
  if {$worst($unit) eq {}} {
    close $summary
    error "unit $unit has no timed endpoint"
  }
  lassign $worst($unit) slack start end
  set name [string map {. _ / _ * {} ? {} [ {} ] {}} $unit]
  report_checks -as_given -to [get_pins $end] > $out/unit_$name.txt

  # depth counts the cells after the launching register
  set channel [open $out/unit_$name.txt r]
  set depth [expr {[regexp -all -line {^\s+\S+\s+\S+ [v^].* -> } [read $channel]] - 1}]
  close $channel
  puts $summary [format "%-22s %10.1f %6d  %s -> %s" $unit $slack $depth $start $end]
}
close $summary

# -----------------------------------------------------------------------------
# Wire load for the border times
# -----------------------------------------------------------------------------
# The times at the borders of the layout units are read from this netlist
# by the static timer, with the wire load per sink of the layout estimate.
# The path report of synthesis takes some 6 s per pin on this design, too
# slow for the tens of thousands of border pins.
set channel [open $out/estimate.txt r]
set estimate [read $channel]
close $channel
if {![regexp {wire_per_sink (\S+)} $estimate -> per_sink]} {
  error "estimate.txt gives no wire load per sink"
}
set channel [open $out/wire_load.txt w]
puts $channel "per_sink $per_sink"
close $channel
