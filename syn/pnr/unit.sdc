# =============================================================================
# unit.sdc : clocks and port delays of every layout unit
# =============================================================================
# Times in picoseconds, as the ASAP7 libraries give them. The clocks are
# those of the subsystem's constraints. Every unit is read with this file,
# and each section applies where the unit has the ports it names. The flow
# appends the unit's port budgets (syn/pnr/budgets), which time every port
# that is not a pin of the subsystem.

set core_period 2778
set mclk_period 20345
set bclk_period 40690

# =============================================================================
# Clocks
# =============================================================================
# A unit without a clock port (decode) times its ports on a virtual core
# clock.
if {[llength [get_ports -quiet clk]]} {
  create_clock -name clk -period $core_period [get_ports clk]
} else {
  create_clock -name clk -period $core_period
}

# master clock and slave bit clock, where the unit has their ports
if {[llength [get_ports -quiet mclk]]} {
  create_clock -name mclk -period $mclk_period [get_ports mclk]
}
if {[llength [get_ports -quiet tdm_bclk_i*]]} {
  create_clock -name bclk -period $bclk_period [get_ports tdm_bclk_i*]
}

# TDM port: the clocks that the port derives
set tdm_port [expr {[llength [get_cells -quiet u_div.bclk_reg*]] > 0}]
if {$tdm_port} {

  # Master bit clock from the divider on the falling edge of mclk. DIV = 0
  # is the fastest setting, so every other divider is timed by it.
  set divider_pin [get_pins -of_objects [get_cells u_div.bclk_reg*] -filter "direction==output"]
  create_generated_clock -name bclk_div -source [get_ports mclk] -edges {2 4 6} $divider_pin

  # copy of the master clock that drives tdm_bclk_o
  set pin_copy [get_pins -of_objects [get_cells u_div.pin_reg*] -filter "direction==output"]
  create_generated_clock -name bclk_pin -source [get_ports mclk] -edges {2 4 6} $pin_copy

  # Both sources of the serial clock at the mux output. The layout reads
  # the netlist flat, where the mux port is gone, so the clocks go on the
  # output of the mux cell whose net leaves the mux.
  set mux_out [get_pins -quiet u_clk_mux/clk_out]
  if {![llength $mux_out]} {
    foreach pin [get_pins -of_objects [get_cells u_clk_mux/*] -filter "direction==output"] {
      foreach load [get_pins -of_objects [get_nets -of_objects $pin] -filter "direction==input"] {
        if {![string match u_clk_mux/* [get_full_name $load]]} { set mux_out $pin }
      }
    }
  }
  create_generated_clock -name sclk_master -source $divider_pin -master_clock bclk_div \
    -divide_by 1 $mux_out
  create_generated_clock -name sclk_slave -source [get_ports tdm_bclk_i] \
    -master_clock bclk -divide_by 1 -add $mux_out

  # The gating checks that the timer infers on the gates of the edge mux
  # and the clock mux in the flat netlist of the layout are turned off.
  # They pair the rising and the falling bit clock, which the edge mux never
  # passes together, and each mux switches only while its inputs are low,
  # because its enables move on the falling edge of their own clock behind
  # two-stage handshakes. Synthesis keeps both muxes whole and infers none.
  set mux_cells [get_cells -quiet {u_clk_mux/* u_edge_mux/*}]
  if {[llength $mux_cells]} {
    set_disable_inferred_clock_gating $mux_cells
  }

  # clk is asynchronous to the clocks that reach no frame FIFO, and the
  # master family to the slave bit clock. The serial clocks at the mux
  # output stay timed against clk, so every path between them is named
  # below. The mux passes one of its two clocks at a time.
  set_clock_groups -asynchronous -group clk -group {mclk bclk_div bclk_pin bclk}
  set_clock_groups -asynchronous -group {mclk bclk_div bclk_pin sclk_master} \
    -group {bclk sclk_slave}
  set_clock_groups -physically_exclusive -group sclk_master -group sclk_slave

  # Frame FIFO storage into the reading clock, bounded to one core period
  # without the clock trees, for the reasons given in the subsystem's
  # constraints. Hold is cut.
  set serial_clocks [get_clocks {sclk_master sclk_slave}]
  set rx_store [get_cells -quiet u_rx_fifo.store_reg*]
  set tx_store [get_cells -quiet u_tx_fifo.store_reg*]
  if {![llength $rx_store] || ![llength $tx_store]} { error "no frame FIFO storage is found" }
  set_max_delay $core_period -ignore_clock_latency -from $rx_store -to [get_clocks clk]
  set_false_path -hold -from $rx_store -to [get_clocks clk]
  set_max_delay $core_period -ignore_clock_latency -from $tx_store -to $serial_clocks
  set_false_path -hold -from $tx_store -to $serial_clocks

  # any other path between clk and the serial clocks, bounded and kept
  # apart for synthesis as in the subsystem's constraints
  set_max_delay $core_period -from [get_clocks clk] -to $serial_clocks
  set_max_delay $core_period -from $serial_clocks -to [get_clocks clk]

  # configuration that the serial side reads, written only while the port
  # is held in reset
  foreach register {
    u_core.cfg_reg*
    u_core.rx_en_reg*
    u_core.tx_en_reg*
    u_core.rx_map_reg*
    u_core.tx_map_reg*
    u_core.cfg_tx_valid_pos*
  } {
    set config_cells [get_cells -quiet $register]
    if {![llength $config_cells]} { error "no configuration register matches $register" }
    set_false_path -from $config_cells -to $serial_clocks
  }

  # clears of the clock muxes and serial reset synchronizers, which drive
  # only asynchronous pins, cut for the reasons given in the subsystem's
  # constraints
  foreach register {reset_clear_reg* edge_clear_reg*} {
    set clear_cells [get_cells -quiet $register]
    if {![llength $clear_cells]} { error "no clear register matches $register" }
    set_false_path -from $clear_cells
  }

  # Paths into the first flop of each synchronizer are cut, for the reasons
  # given in the subsystem's constraints. Synthesis names the flops of the
  # kept muxes below the mux port and the flat layout netlist beside it, so
  # either separator is taken, and a name that matches neither stops the run.
  set sync_stages {
    u_level_sync.stage_reg[0]*
    u_core.u_ack_sync.stage_reg[0]*
    u_frame_sync.u_sync.stage_reg[0]*
    u_sync_err_sync.u_sync.stage_reg[0]*
    u_ovf_sync.u_sync.stage_reg[0]*
    u_unf_sync.u_sync.stage_reg[0]*
    u_par_sync.u_sync.stage_reg[0]*
    u_corr_sync.u_sync.stage_reg[0]*
    u_rx_fifo.u_rd_sync.stage_reg[0]*
    u_rx_fifo.u_wr_sync.stage_reg[0]*
    u_tx_fifo.u_rd_sync.stage_reg[0]*
    u_tx_fifo.u_wr_sync.stage_reg[0]*
    u_serial_rst0.stage_reg[0]*
    u_rise_rst.stage_reg[0]*
    u_fall_rst.stage_reg[0]*
    u_slave_rst.stage_reg[0]*
    u_edge_mux@enable0_meta_reg*
    u_edge_mux@enable1_meta_reg*
    u_edge_mux@enable0_seen_meta_reg*
    u_edge_mux@enable1_seen_meta_reg*
    u_clk_mux@enable0_meta_reg*
    u_clk_mux@enable1_meta_reg*
    u_clk_mux@enable0_seen_meta_reg*
    u_clk_mux@enable1_seen_meta_reg*
  }
  foreach stage $sync_stages {
    set stage_cells {}
    foreach separator {/ .} {
      if {![llength $stage_cells]} {
        set stage_cells [get_cells -quiet [string map [list @ $separator] $stage]]
      }
    }
    if {![llength $stage_cells]} { error "no synchronizer flop matches $stage" }
    set_false_path -to $stage_cells
  }
}

# The subsystem's own logic has only the reset synchronizer of the master
# clock on it, and no crossing that is timed.
if {!$tdm_port && [llength [get_clocks -quiet mclk]]} {
  set_clock_groups -asynchronous -group clk -group mclk
}

# =============================================================================
# Core-domain ports
# =============================================================================
# APB, AXI, interrupt and fault pins of the subsystem get the figures of the
# top-level constraints: 30 % of the period outside for setup, and 10 % for
# hold on inputs and as a hold need on outputs. Every other port is a border
# between units and takes its budget.
set top_inputs  {s_apb_* m_axi_*}
set top_outputs {s_apb_* m_axi_* irq_host fault_* tdm_bclk_oe tdm_fsync_oe}

proc matches {name patterns} {
  foreach pattern $patterns {
    if {[string match $pattern $name]} { return 1 }
  }
  return 0
}

foreach port [all_inputs] {
  if {[matches [get_full_name $port] $top_inputs]} {
    set_input_delay -clock clk -max [expr {0.3 * $core_period}] $port
    set_input_delay -clock clk -min [expr {0.1 * $core_period}] $port
  }
}

foreach port [all_outputs] {
  if {[matches [get_full_name $port] $top_outputs]} {
    set_output_delay -clock clk -max [expr {0.3 * $core_period}] $port
    set_output_delay -clock clk -min [expr {-0.1 * $core_period}] $port
  }
}

# =============================================================================
# Serial pins
# =============================================================================
# Top-level figures. The partner launches on the BCLK edge opposite the one
# that samples, so inputs count from the falling edge and outputs are due
# at the rising one. Each pin is timed against the slave pin clock and
# against the forwarded master clock.
if {[llength [get_ports -quiet mclk_rst_n]]} {
  set_input_delay -clock mclk -max [expr {0.3 * $mclk_period}] [get_ports mclk_rst_n]
  set_input_delay -clock mclk -min 0                           [get_ports mclk_rst_n]
}
if {$tdm_port} {

  set serial_in  [get_ports {tdm_fsync_i tdm_sdin}]
  set serial_out [get_ports {tdm_fsync_o tdm_sdout tdm_sdout_oe}]
  foreach reference {bclk bclk_pin} {
    set_input_delay  -clock $reference -clock_fall -add_delay \
      -max [expr {0.25 * $bclk_period}] $serial_in
    set_input_delay  -clock $reference -clock_fall -add_delay \
      -min [expr {0.05 * $bclk_period}] $serial_in
    set_output_delay -clock $reference -add_delay \
      -max [expr {0.25 * $bclk_period}] $serial_out
    set_output_delay -clock $reference -add_delay \
      -min [expr {-0.05 * $bclk_period}] $serial_out
  }
  # tdm_bclk_o is the forwarded master clock itself and carries no delay
}
