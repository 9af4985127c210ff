# =============================================================================
# pnr_border_times.tcl : times at the borders of the layout units
# =============================================================================
# The static timer reads the netlist of the whole design, in which every
# layout unit is kept as a module, and gives for each port bit of each
# instance the latest and earliest arrival and the times at which the other
# side needs it.

# The timer takes no words after its script, so they come from the
# environment.
foreach name {netlist top sdc libs modules wire out} {
  set $name $::env(BORDER_[string toupper $name])
}

foreach lib $libs { read_liberty $lib }
read_verilog $netlist
link_design $top

# -----------------------------------------------------------------------------
# Core clock and the subsystem's port figures
# -----------------------------------------------------------------------------
# Only the core clock crosses the borders of the units. The other clocks
# reach no border, and their registers stay unclocked here.
set channel [open $sdc r]
regexp -line {^set core_period\s+(\S+)} [read $channel] -> core_period
close $channel
create_clock -name clk -period $core_period [get_ports clk]

set core_inputs  [get_ports -quiet -filter "direction==input" {s_apb_* m_axi_*}]
set core_outputs [get_ports -quiet -filter "direction==output" {s_apb_* m_axi_* irq_host fault_*}]
set static       [get_ports -quiet {rst_n instance_id*}]

# Times at the ports, as the timer gives no arrival at a port: for an input
# the arrival (max, min), for an output the required time and the hold need.
set port_times {}
foreach {ports delay max min} [list \
    $core_inputs  set_input_delay  [expr {0.3 * $core_period}] [expr {0.1 * $core_period}] \
    $core_outputs set_output_delay [expr {0.3 * $core_period}] [expr {-0.1 * $core_period}] \
    $static       set_input_delay  [expr {0.3 * $core_period}] 0] {
  if {![llength $ports]} continue
  $delay -clock clk -max $max $ports
  $delay -clock clk -min $min $ports
  foreach port $ports {
    if {$delay eq "set_input_delay"} {
      dict set port_times [get_full_name $port] [list $max $min]
    } else {
      dict set port_times [get_full_name $port] [list [expr {$core_period - $max}] [expr {-$min}]]
    }
  }
}

# -----------------------------------------------------------------------------
# Wires
# -----------------------------------------------------------------------------
# Synthesis counts a wire load for each sink of a net. A wire load table of
# that figure per sink, in a library of its own beside the output, gives the
# same load to every net. Max times then follow the path report of
# synthesis, and min times are taken without wires, which errs on the safe
# side for hold.
set table [file rootname $out]_wires.lib
set channel [open $table w]
puts $channel "library (border_wires) {
  time_unit : \"1ps\";
  capacitive_load_unit (1,ff);
  resistance_unit : \"1kohm\";
  wire_load (\"per_sink\") {
    capacitance : 1;
    resistance : 0;
    slope : $wire;
    fanout_length (1, $wire);
  }
}"
close $channel

proc time_pins {delay} {
  report_checks -path_delay $delay > /dev/null
}

# -----------------------------------------------------------------------------
# Leaf pins on the net of a border pin
# -----------------------------------------------------------------------------
# Units can sit inside other units, so a border net is followed through
# every level: down through the pins of the instances on it, and up through
# the port of its own module, whose pin on the parent instance carries the
# port's name. Each leaf is listed with its kind (driver or load) and its
# side, inside the unit when its name starts with the instance's.
set parent_of {}

proc net_leaves {net scope} {
  global parent_of visited leaves ports
  set name [get_full_name $net]
  if {[dict exists $visited $name]} return
  dict set visited $name 1
  foreach pin [get_pins -quiet -of_objects $net] {
    if {[$pin is_leaf]} {
      lappend leaves $pin
      continue
    }
    set inner [get_nets -quiet [get_full_name $pin]]
    if {[llength $inner]} { net_leaves $inner [get_full_name [$pin instance]] }
  }
  if {$scope eq ""} {
    set ports [concat $ports [get_ports -quiet -of_objects $net]]
    return
  }
  set local [string range $name [string length $scope/] end]
  set up [get_pins -quiet $scope/$local]
  if {[llength $up]} { net_leaves [$up net] [dict get $parent_of $scope] }
}

proc border_leaves {pin scope} {
  global visited leaves ports
  set visited {}
  set leaves {}
  set ports {}
  net_leaves [$pin net] $scope
  set instance [get_full_name [$pin instance]]
  set entries {}
  foreach leaf $leaves {
    set side [expr {[string first $instance/ [get_full_name $leaf]] == 0 ? "inside" : "outside"}]
    if {[$leaf is_driver]} { lappend entries [list $leaf driver $side] }
    if {[$leaf is_load]} { lappend entries [list $leaf load $side] }
  }
  foreach port $ports {
    set kind [expr {[get_property $port direction] eq "input" ? "driver" : "load"}]
    lappend entries [list [get_full_name $port] $kind port]
  }
  return $entries
}

proc times {object kind} {
  set found {}
  foreach edge {rise fall} {
    set time [get_property $object arrival_${kind}_$edge]
    if {[string is double -strict $time] && abs($time) < 1e20} { lappend found $time }
  }
  return $found
}

proc slack {object kind} {
  set value [get_property $object slack_$kind]
  if {[string is double -strict $value] && abs($value) < 1e20} { return $value }
  return {}
}

# -----------------------------------------------------------------------------
# Border pins
# -----------------------------------------------------------------------------
set wanted {}
foreach module $modules { dict set wanted $module 1 }

# every hierarchical instance, with its parent, down from the top
set instances {}
set queue [list {}]
while {[llength $queue]} {
  set scope [lindex $queue 0]
  set queue [lrange $queue 1 end]
  set pattern [expr {$scope eq "" ? "*" : "$scope/*"}]
  foreach cell [get_cells -quiet $pattern] {
    if {![get_property $cell is_hierarchical]} continue
    set instance [get_full_name $cell]
    dict set parent_of $instance $scope
    lappend instances [list $cell $scope]
    lappend queue $instance
  }
}

set borders {}
foreach entry $instances {
  lassign $entry cell scope
  set module [get_property $cell ref_name]
  regsub {(\$v?\d+|__[0-9a-f]+)$} $module {} module
  if {![dict exists $wanted $module]} continue
  set instance [get_full_name $cell]
  foreach pin [get_pins -of_objects $cell] {
    set name [string range [get_full_name $pin] [string length $instance/] end]
    if {[lsearch -exact {clk mclk tdm_bclk_i} [regsub {\[.*$} $name {}]] >= 0} continue
    lappend borders [list $instance $module [get_property $pin direction] $name [border_leaves $pin $scope]]
  }
}

# The arrival is that at the cell that drives the net. The border is needed
# by the earliest required time of the loads beyond it for setup, and by
# the latest hold need of those loads (arrival less hold slack) for hold.
# Of the two edges the one on the safe side is taken.
proc border_times {borders kind} {
  set result {}
  foreach border $borders {
    lassign $border instance module direction name leaves
    set far [expr {$direction eq "input" ? "inside" : "outside"}]
    set arrivals {}
    set needs {}
    foreach entry $leaves {
      lassign $entry leaf role side
      if {$side eq "port"} {
        global port_times
        if {![dict exists $port_times $leaf]} continue
        lassign [dict get $port_times $leaf] late early
        set time [expr {$kind eq "max" ? $late : $early}]
        if {$role eq "driver"} { lappend arrivals $time } elseif {$far eq "outside"} { lappend needs $time }
        continue
      }
      if {$role eq "driver"} {
        set arrivals [concat $arrivals [times $leaf $kind]]
      } elseif {$side eq $far} {
        set edges [times $leaf $kind]
        set leaf_slack [slack $leaf $kind]
        if {![llength $edges] || $leaf_slack eq {}} continue
        if {$kind eq "max"} {
          lappend needs [expr {[tcl::mathfunc::min {*}$edges] + $leaf_slack}]
        } else {
          lappend needs [expr {[tcl::mathfunc::max {*}$edges] - $leaf_slack}]
        }
      }
    }
    set arrival -
    set need -
    if {[llength $arrivals]} {
      set pick [expr {$kind eq "max" ? "max" : "min"}]
      set arrival [format %.1f [tcl::mathfunc::$pick {*}$arrivals]]
    }
    if {[llength $needs]} {
      set pick [expr {$kind eq "max" ? "min" : "max"}]
      set need [format %.1f [tcl::mathfunc::$pick {*}$needs]]
    }
    lappend result [list $arrival $need]
  }
  return $result
}

# hold first, without wires
puts stderr "border pins: [llength $borders]"
time_pins min
set early [border_times $borders min]

read_liberty $table
set_wire_load_mode top
set_wire_load_model -name per_sink -library border_wires
time_pins max
set late [border_times $borders max]

set result [open $out w]
puts $result "instance\tmodule\tdirection\tpin\tarrival_max\trequired_max\tarrival_min\trequired_min"
foreach border $borders max_times $late min_times $early {
  lassign $border instance module direction name
  puts $result [join [concat [list $instance $module $direction $name] $max_times $min_times] "\t"]
}
close $result
