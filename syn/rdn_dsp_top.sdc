# =============================================================================
# rdn_dsp_top.sdc : clocks and port delays of the subsystem
# =============================================================================
# Times in picoseconds, as the ASAP7 libraries give them.

set core_period 2778
set mclk_period 20345
set bclk_period 40690
set ports       4

# =============================================================================
# Clocks
# =============================================================================
create_clock -name clk  -period $core_period [get_ports clk]
create_clock -name mclk -period $mclk_period [get_ports mclk]

# Each TDM port is kept whole for layout, so the names of its cells follow
# a / after the instance.
for {set p 0} {$p < $ports} {incr p} {
  set port_path "g_tdm\[$p\].u_tdm/"

  # slave bit clock at the pin
  create_clock -name bclk$p -period $bclk_period [get_ports "tdm_bclk_i\[$p\]"]

  # Master bit clock from the divider on the falling edge of mclk. DIV = 0
  # is the fastest setting, so every other divider is timed by it.
  set divider_pin [get_pins -of_objects [get_cells "${port_path}u_div.bclk_reg*"] \
    -filter "direction==output"]
  create_generated_clock -name bclk_div$p -source [get_ports mclk] -edges {2 4 6} $divider_pin

  # copy of the master clock that drives tdm_bclk_o
  set pin_copy [get_pins -of_objects [get_cells "${port_path}u_div.pin_reg*"] \
    -filter "direction==output"]
  create_generated_clock -name bclk_pin$p -source [get_ports mclk] -edges {2 4 6} $pin_copy

  # both sources of the serial clock at the mux output
  set mux_out [get_pins "${port_path}u_clk_mux/clk_out"]
  create_generated_clock -name sclk_master$p -source $divider_pin -master_clock bclk_div$p \
    -divide_by 1 $mux_out
  create_generated_clock -name sclk_slave$p -source [get_ports "tdm_bclk_i\[$p\]"] \
    -master_clock bclk$p -divide_by 1 -add $mux_out
}

# =============================================================================
# Clock groups
# =============================================================================
# clk is asynchronous to the clocks that reach no frame FIFO. The serial
# clocks at the mux output stay timed against clk, so that every path
# between them is named below.
set serial_free [list mclk]
for {set p 0} {$p < $ports} {incr p} {
  lappend serial_free bclk_div$p bclk_pin$p bclk$p
}
set_clock_groups -asynchronous -group clk -group $serial_free

# The master family and the slave bit clock of each port are independent.
set mclk_family {mclk}
for {set p 0} {$p < $ports} {incr p} {
  lappend mclk_family bclk_div$p bclk_pin$p sclk_master$p
}
set serial_groups [list -group $mclk_family]
for {set p 0} {$p < $ports} {incr p} {
  lappend serial_groups -group [list bclk$p sclk_slave$p]
}
set_clock_groups -asynchronous {*}$serial_groups

# The mux passes one of its two clocks at a time.
for {set p 0} {$p < $ports} {incr p} {
  set_clock_groups -physically_exclusive -group sclk_master$p -group sclk_slave$p
}

# =============================================================================
# Frame FIFO storage
# =============================================================================
# The last sample of a frame and its commit leave the serial side on the
# same bit clock edge, and the reader judges the whole head frame from the
# storage as soon as the Gray pointer has passed its synchronizer, about
# two core periods later. The storage is therefore bounded to one core
# period into the reading clock, with the clock trees left out because the
# two clocks share no edge. Hold is cut, because the reader uses a frame
# only after its pointer has passed the synchronizer, and the writer leaves
# it alone until the reader releases it.
for {set p 0} {$p < $ports} {incr p} {
  set port_path "g_tdm\[$p\].u_tdm/"
  set serial_clocks [get_clocks [list sclk_master$p sclk_slave$p]]
  set rx_store [get_cells "${port_path}u_rx_fifo.store_reg*"]
  set tx_store [get_cells "${port_path}u_tx_fifo.store_reg*"]

  set_max_delay $core_period -ignore_clock_latency -from $rx_store -to [get_clocks clk]
  set_false_path -hold -from $rx_store -to [get_clocks clk]
  set_max_delay $core_period -ignore_clock_latency -from $tx_store -to $serial_clocks
  set_false_path -hold -from $tx_store -to $serial_clocks
}

# Any other path between clk and a serial clock is bounded by one core
# period as well. The exceptions of this file name every such path, and a
# false path counts before these limits, so they only hold a path that
# nothing names. They also let synthesis treat clk and the serial clocks as
# apart, with an aim for each, instead of building the core for a miss of
# the serial side. They keep the clock latency, because synthesis applied
# such clock limits to the serial input pins too when they ignored it.
for {set p 0} {$p < $ports} {incr p} {
  set serial_clocks [get_clocks [list sclk_master$p sclk_slave$p]]
  set_max_delay $core_period -from [get_clocks clk] -to $serial_clocks
  set_max_delay $core_period -from $serial_clocks -to [get_clocks clk]
}

# =============================================================================
# Static configuration
# =============================================================================
# The configuration registers that the serial side reads can be written only
# while the port is held in reset and the serial side has acknowledged it.
# The serial side leaves reset through two reset synchronizers after the
# request falls, so the values are settled for several bit clocks by then.
set config_registers {
  u_core.cfg_reg*
  u_core.rx_en_reg*
  u_core.tx_en_reg*
  u_core.rx_map_reg*
  u_core.tx_map_reg*
  u_core.cfg_tx_valid_pos*
}
for {set p 0} {$p < $ports} {incr p} {
  set port_path "g_tdm\[$p\].u_tdm/"
  set serial_clocks [get_clocks [list sclk_master$p sclk_slave$p]]
  foreach register $config_registers {
    set_false_path -from [get_cells "$port_path$register"] -to $serial_clocks
  }
}

# =============================================================================
# Clock mux clears
# =============================================================================
# The clears of the clock muxes and of the serial reset synchronizers drive
# only asynchronous set and clear pins. They assert without a clock. The
# clear of the port mux and the synchronizers falls after rst_n, while every
# branch that it clears is closed, so no clock edge meets the release. The
# clear of the edge mux falls after mclk_rst_n, where each flop that it
# clears either takes its cleared value again at the next edge or is the
# first stage of a synchronizer, so no time is owed there either.
set clear_registers {
  reset_clear_reg*
  edge_clear_reg*
}
for {set p 0} {$p < $ports} {incr p} {
  set port_path "g_tdm\[$p\].u_tdm/"
  foreach register $clear_registers {
    set_false_path -from [get_cells "$port_path$register"]
  }
}

# =============================================================================
# Synchronizer inputs
# =============================================================================
# Every path into the first flop of a synchronizer is cut. That flop samples
# a signal of another clock and the second flop resolves it, so no time is
# owed there in silicon. The clock groups above cover only some of these
# paths, and the layout estimate does not see the serial clocks behind the
# kept clock mux and times the paths against clk, so each cut is named by
# its endpoint.
#
# The same-domain terms of these flops (the synchronous reset, and the other
# branch's seen flag in a clock mux) are one gate deep and are cut with
# them. A late value there delays the handshake by one receiving cycle.
#
# The FIFO pointers are Gray coded and move once per frame, so skew between
# their bits cannot show a false pointer.

# level, acknowledge and event synchronizers into clk, FIFO pointers both
# ways, port reset request into the serial clock, and mclk_rst_n into the
# slave bit clocks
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
}

# handshakes between the two branches of each clock mux
set mux_stages {
  u_edge_mux/enable0_meta_reg*
  u_edge_mux/enable1_meta_reg*
  u_edge_mux/enable0_seen_meta_reg*
  u_edge_mux/enable1_seen_meta_reg*
  u_clk_mux/enable0_meta_reg*
  u_clk_mux/enable1_meta_reg*
  u_clk_mux/enable0_seen_meta_reg*
  u_clk_mux/enable1_seen_meta_reg*
}

for {set p 0} {$p < $ports} {incr p} {
  set port_path "g_tdm\[$p\].u_tdm/"
  foreach stage [concat $sync_stages $mux_stages] {
    set_false_path -to [get_cells "$port_path$stage"]
  }
}

# =============================================================================
# Core-domain ports
# =============================================================================
# 30% of the period outside the block for setup, 10% for hold
set core_inputs  [get_ports -filter "direction==input" {s_apb_* m_axi_*}]
set core_outputs [get_ports {s_apb_prdata* s_apb_pready s_apb_pslverr m_axi_aw* m_axi_w*
  m_axi_bready m_axi_ar* m_axi_rready irq_host fault_* tdm_bclk_oe* tdm_fsync_oe*}]
set core_outputs [get_ports -filter "direction==output" $core_outputs]

set_input_delay  -clock clk -max [expr {0.3 * $core_period}]  $core_inputs
set_input_delay  -clock clk -min [expr {0.1 * $core_period}]  $core_inputs
set_output_delay -clock clk -max [expr {0.3 * $core_period}]  $core_outputs
set_output_delay -clock clk -min [expr {-0.1 * $core_period}] $core_outputs

# Resets are synchronized inside and the strap is static, so they get the
# same budget with no hold margin.
set_input_delay -clock clk  -max [expr {0.3 * $core_period}] [get_ports {rst_n instance_id*}]
set_input_delay -clock clk  -min 0                           [get_ports {rst_n instance_id*}]
set_input_delay -clock mclk -max [expr {0.3 * $mclk_period}] [get_ports mclk_rst_n]
set_input_delay -clock mclk -min 0                           [get_ports mclk_rst_n]

# =============================================================================
# Serial pins
# =============================================================================
# The partner launches on the BCLK edge opposite the one that samples, so
# inputs count from the falling edge and outputs are due at the rising one.
# Each pin is timed against the slave pin clock and against the forwarded
# master clock.
for {set p 0} {$p < $ports} {incr p} {
  set serial_in  [get_ports "tdm_fsync_i\[$p\] tdm_sdin\[$p\]"]
  set serial_out [get_ports "tdm_fsync_o\[$p\] tdm_sdout\[$p\] tdm_sdout_oe\[$p\]"]
  foreach reference [list bclk$p bclk_pin$p] {
    set_input_delay  -clock $reference -clock_fall -add_delay \
      -max [expr {0.25 * $bclk_period}] $serial_in
    set_input_delay  -clock $reference -clock_fall -add_delay \
      -min [expr {0.05 * $bclk_period}] $serial_in
    set_output_delay -clock $reference -add_delay \
      -max [expr {0.25 * $bclk_period}] $serial_out
    set_output_delay -clock $reference -add_delay \
      -min [expr {-0.05 * $bclk_period}] $serial_out
  }
}

# tdm_bclk_o is the forwarded master clock itself (bclk_pin), so it carries
# no output delay of its own.
