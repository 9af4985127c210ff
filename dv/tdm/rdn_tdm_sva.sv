// =============================================================================
// rdn_tdm_sva.sv : bound checkers of the TDM port and frame FIFO
// =============================================================================

// =============================================================================
// Frame FIFO
// =============================================================================
module rdn_frame_fifo_sva #(
    parameter PTR_W = 3
) (
    input logic             wr_clk,
    input logic             wr_rst_n,
    input logic             wr_en,
    input logic             wr_commit,
    input logic             wr_full,
    input logic [PTR_W-1:0] wr_bin_reg,
    input logic [PTR_W-1:0] wr_gray_reg,
    input logic [PTR_W-1:0] rd_gray_wclk,
    input logic             rd_clk,
    input logic             rd_rst_n,
    input logic             rd_release,
    input logic             rd_empty,
    input logic [PTR_W-1:0] rd_bin_reg,
    input logic [PTR_W-1:0] rd_gray_reg,
    input logic [PTR_W-1:0] wr_gray_rclk
);

  localparam logic [PTR_W-1:0] ONE = 1;
  localparam logic [PTR_W-1:0] FRAMES = 1 << (PTR_W - 1);

  function automatic logic [PTR_W-1:0] gray_to_bin(logic [PTR_W-1:0] gray);
    for (int i = 0; i < PTR_W; i++) gray_to_bin[i] = ^(gray >> i);
  endfunction

  // Each side is checked only once it has been through a reset of its own,
  // because a random start state holds until the reset reaches that clock.
  // A check that reads the previous edge also needs that edge checked,
  // because a reset of one edge leaves the older value behind in the past.
  logic wr_reset_seen = 1'b0;
  logic rd_reset_seen = 1'b0;
  logic wr_checked_prev = 1'b0;
  logic rd_checked_prev = 1'b0;
  wire  wr_checked = wr_reset_seen && (wr_rst_n === 1'b1);
  wire  rd_checked = rd_reset_seen && (rd_rst_n === 1'b1);

  always @(posedge wr_clk) begin
    if (wr_rst_n === 1'b0) wr_reset_seen <= 1'b1;
    wr_checked_prev <= wr_checked;
  end

  always @(posedge rd_clk) begin
    if (rd_rst_n === 1'b0) rd_reset_seen <= 1'b1;
    rd_checked_prev <= rd_checked;
  end

  // occupancy seen from either side never exceeds the storage
  a_wr_occupancy :
  assert property (@(posedge wr_clk) disable iff (!wr_checked)
      PTR_W'(wr_bin_reg - gray_to_bin(rd_gray_wclk)) <= FRAMES);

  a_rd_occupancy :
  assert property (@(posedge rd_clk) disable iff (!rd_checked)
      PTR_W'(gray_to_bin(wr_gray_rclk) - rd_bin_reg) <= FRAMES);

  // write side
  a_no_write_full :
  assert property (@(posedge wr_clk) disable iff (!wr_checked) wr_en |-> !wr_full);

  a_no_commit_full :
  assert property (@(posedge wr_clk) disable iff (!wr_checked) wr_commit |-> !wr_full);

  a_commit_one_step :
  assert property (@(posedge wr_clk) disable iff (!wr_checked)
      wr_commit |=> wr_bin_reg == $past(wr_bin_reg) + ONE);

  a_wr_counter_hold :
  assert property (@(posedge wr_clk) disable iff (!wr_checked)
      !wr_commit |=> $stable(wr_bin_reg));

  a_wr_gray :
  assert property (@(posedge wr_clk) disable iff (!wr_checked)
      wr_gray_reg == (wr_bin_reg ^ (wr_bin_reg >> 1)));

  a_wr_gray_one_bit :
  assert property (@(posedge wr_clk) disable iff (!wr_checked || !wr_checked_prev)
      $changed(wr_gray_reg) |-> $onehot(wr_gray_reg ^ $past(wr_gray_reg)));

  // read side
  a_no_release_empty :
  assert property (@(posedge rd_clk) disable iff (!rd_checked) rd_release |-> !rd_empty);

  a_release_one_step :
  assert property (@(posedge rd_clk) disable iff (!rd_checked)
      rd_release |=> rd_bin_reg == $past(rd_bin_reg) + ONE);

  a_rd_counter_hold :
  assert property (@(posedge rd_clk) disable iff (!rd_checked)
      !rd_release |=> $stable(rd_bin_reg));

  a_rd_gray :
  assert property (@(posedge rd_clk) disable iff (!rd_checked)
      rd_gray_reg == (rd_bin_reg ^ (rd_bin_reg >> 1)));

  a_rd_gray_one_bit :
  assert property (@(posedge rd_clk) disable iff (!rd_checked || !rd_checked_prev)
      $changed(rd_gray_reg) |-> $onehot(rd_gray_reg ^ $past(rd_gray_reg)));

endmodule

// =============================================================================
// Port core side: reset handshake, register bus and streams
// =============================================================================
module rdn_tdm_core_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        ctrl_reset_reg,
    input logic        serial_reset_seen,
    input logic        started,
    input logic        running_reg,
    input logic        flush_reg,
    input logic        rb_req,
    input logic        rb_ack,
    input logic [31:0] rb_rdata,
    input logic        rb_err,
    input logic        m_rx_valid,
    input logic        m_rx_ready,
    input logic [31:0] m_rx_data,
    input logic        m_rx_par,
    input logic        m_rx_last,
    input logic        rx_load,
    input logic        rx_send_reg,
    input logic        rx_keep,
    input logic [32:0] rx_rd_data,
    input logic        s_tx_ready
);

  // four-phase reset handshake
  a_ack_rises_on_request :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || started !== 1'b1)
      $rose(serial_reset_seen) |-> ctrl_reset_reg);

  a_ack_falls_on_release :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || started !== 1'b1)
      $fell(serial_reset_seen) |-> !ctrl_reset_reg);

  a_stop_on_request :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) ctrl_reset_reg |=> !running_reg);

  a_run_after_ack_low :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      $rose(running_reg) |-> $past(!ctrl_reset_reg && !serial_reset_seen));

  a_flushed_until_run :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) serial_reset_seen |=> flush_reg);

  a_endpoints_closed :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      !running_reg |-> !m_rx_valid && !s_tx_ready);

  // register bus
  a_rb_one_cycle :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) rb_ack |=> !rb_ack);

  a_rb_not_combinational :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) rb_ack |-> $past(rb_req));

  a_rb_quiet :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      !rb_ack |-> (rb_rdata == 32'd0) && !rb_err);

  // RX stream source
  a_rx_hold :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || running_reg !== 1'b1)
      m_rx_valid && !m_rx_ready |=> m_rx_valid && $stable({m_rx_data, m_rx_par, m_rx_last}));

  // A sample leaves with good parity unless the FIFO read it with bad parity,
  // which marks a sample that became uncorrectable after its frame was judged.
  logic rx_from_bad = 1'b0;

  always @(posedge clk) begin
    if (rx_load && rx_send_reg) rx_from_bad <= rx_keep && (^rx_rd_data);
  end

  a_rx_parity :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      m_rx_valid |-> !(^{m_rx_par, m_rx_data}) || rx_from_bad);

endmodule

// =============================================================================
// Port pins
// =============================================================================
module rdn_tdm_port_sva (
    input logic clk,
    input logic port_running,
    input logic tdm_sdout_oe
);

  // SDOUT released whenever the core side is held, from rst_n on
  a_sdout_released :
  assert property (@(posedge clk) (port_running === 1'b0) |-> (tdm_sdout_oe === 1'b0));

endmodule

// =============================================================================
// Serial side: frame position and slot map
// =============================================================================
module rdn_tdm_serial_sva (
    input logic        sclk,
    input logic        srst_n,
    input logic        acquire,
    input logic        cfg_fs_delay,
    input logic [ 4:0] bit_reg,
    input logic [ 3:0] slot_reg,
    input logic        rx_wr_en,
    input logic [ 3:0] rx_wr_slot,
    input logic [63:0] cfg_rx_map,
    input logic        tx_release,
    input logic        tx_empty
);

  // checked from the first serial reset on, as in the FIFO checker
  logic reset_seen = 1'b0;
  logic checked_prev = 1'b0;
  wire  checked = reset_seen && (srst_n === 1'b1);

  // The map is taken at the edge that ends the slot, because rst_n clears it
  // while the serial side still runs until its own reset arrives.
  logic [63:0] map_prev;

  always @(posedge sclk) begin
    if (srst_n === 1'b0) reset_seen <= 1'b1;
    checked_prev <= checked;
    map_prev     <= cfg_rx_map;
  end

  // slot 0 starts at the accepted FSYNC, and the map applies unchanged
  a_resync_slot0 :
  assert property (@(posedge sclk) disable iff (!checked)
      acquire |=> (slot_reg == 4'd0) && (bit_reg == (cfg_fs_delay ? 5'd0 : 5'd1)));

  a_slot_map :
  assert property (@(posedge sclk) disable iff (!checked || !checked_prev)
      rx_wr_en |-> rx_wr_slot == map_prev[$past(slot_reg)*4+:4]);

  a_tx_release_held :
  assert property (@(posedge sclk) disable iff (!checked) tx_release |-> !tx_empty);

endmodule
