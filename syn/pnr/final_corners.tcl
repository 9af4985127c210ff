# =============================================================================
# final_corners.tcl : slack per corner and routing faults after routing
# =============================================================================
# Runs after the flow's final report, on the extracted parasitics. The
# flow's own figures take the worst of both corners, so each corner is
# reported here by itself.

set report $::env(REPORTS_DIR)/6_corners.rpt
set channel [open $report w]
close $channel

proc section {report title} {
  set channel [open $report a]
  puts $channel "== $title"
  close $channel
}

# -----------------------------------------------------------------------------
# Slack per corner
# -----------------------------------------------------------------------------
# worst path of each group, then every failing endpoint for the total
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    section $report "$corner $delay worst"
    report_checks -corner $corner -path_delay $delay -format end -group_path_count 1 \
      -endpoint_path_count 1 -digits 2 -no_line_splits >> $report
    section $report "$corner $delay failing"
    report_checks -corner $corner -path_delay $delay -format end -group_path_count 1000000 \
      -endpoint_path_count 1 -slack_max 0 -digits 2 -no_line_splits >> $report
  }
}

# Register-to-register paths inside the unit do not depend on the share of
# the period given to its ports.
# A unit without registers (decode) has none of these paths.
foreach corner $::env(CORNERS) {
  section $report "$corner max internal"
  if {[llength [all_registers]]} {
    report_checks -corner $corner -path_delay max -from [all_registers] -to [all_registers] \
      -format end -group_path_count 1 -endpoint_path_count 1 -digits 2 -no_line_splits >> $report
  } else {
    set channel [open $report a]
    puts $channel "No paths found."
    close $channel
  }
}

# -----------------------------------------------------------------------------
# Crossings
# -----------------------------------------------------------------------------
# Worst path each way between the core clock and the serial clocks of a TDM
# port, where only the frame FIFO storage is timed.
set serial_clocks [get_clocks -quiet {sclk_master sclk_slave}]
set core_clock [get_clocks -quiet clk]
if {[llength $serial_clocks] && [llength $core_clock]} {
  foreach corner $::env(CORNERS) {
    foreach {title from to} [list "from clk" $core_clock $serial_clocks "to clk" $serial_clocks $core_clock] {
      section $report "$corner crossings $title"
      report_checks -corner $corner -path_delay max -from $from -to $to -format end \
        -group_path_count 1 -endpoint_path_count 1 -digits 2 -no_line_splits >> $report
    }
  }
}

# -----------------------------------------------------------------------------
# Routing
# -----------------------------------------------------------------------------
# A signal net with two or more pins and no wire is unrouted.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL"} continue
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} continue
  if {[$net getWire] eq "NULL"} { incr unrouted }
}
section $report "unrouted nets"
set channel [open $report a]
puts $channel "unrouted $unrouted"
puts $channel "wiring faults [check_wiring]"
close $channel
section $report "end"
