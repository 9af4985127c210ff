# =============================================================================
# pnr_synth.tcl : gatesyn run of one layout unit
# =============================================================================

lassign $argv top filelist params sdc out threads libs macro_libs dont_use blackboxes keeps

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
foreach param $params { lappend rtl_options -parameter $param }
read_rtl {*}$rtl_options {*}$sources

set_design_rules -same_polarity

# The clock mux keeps its ports because the constraints put the serial
# clocks on its output pin.
foreach module $keeps { set_keep_hierarchy -in_place $module }

read_sdc $sdc
set_layout_estimate -figures {aim 0.9}
synthesize -stages $out/stages

# -----------------------------------------------------------------------------
# Results
# -----------------------------------------------------------------------------
write_netlist $out/$top.v
report_cell_usage -flat > $out/cells.txt
report_design_area      > $out/area.txt
report_worst_slack -as_given > $out/worst_slack.txt
