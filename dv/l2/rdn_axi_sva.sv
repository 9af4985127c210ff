// =============================================================================
// rdn_axi_sva.sv : AXI4 rules on the master's five channels
// =============================================================================

module rdn_axi_sva (
    input         clk,
    input         rst_n,
    input [  3:0] m_axi_awid,
    input [ 31:0] m_axi_awaddr,
    input [  7:0] m_axi_awlen,
    input [  2:0] m_axi_awsize,
    input [  1:0] m_axi_awburst,
    input         m_axi_awvalid,
    input         m_axi_awready,
    input [127:0] m_axi_wdata,
    input [ 15:0] m_axi_wstrb,
    input         m_axi_wlast,
    input         m_axi_wvalid,
    input         m_axi_wready,
    input [  3:0] m_axi_bid,
    input         m_axi_bvalid,
    input         m_axi_bready,
    input [  3:0] m_axi_arid,
    input [ 31:0] m_axi_araddr,
    input [  7:0] m_axi_arlen,
    input [  2:0] m_axi_arsize,
    input [  1:0] m_axi_arburst,
    input         m_axi_arvalid,
    input         m_axi_arready,
    input [  3:0] m_axi_rid,
    input         m_axi_rlast,
    input         m_axi_rvalid,
    input         m_axi_rready
);

  // ===========================================================================
  // Valid held, payload stable
  // ===========================================================================
  ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid &&
      $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}
  ));

  aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid &&
      $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}
  ));

  w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid &&
      $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ));

  // ===========================================================================
  // Aligned INCR bursts inside one 4 KiB page
  // ===========================================================================
  ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> (m_axi_arsize == 3'd4) && (m_axi_arburst == 2'b01) &&
      (m_axi_araddr[3:0] == 4'd0) &&
      ({1'b0, m_axi_araddr[11:0]} + ({5'd0, m_axi_arlen} + 13'd1) * 13'd16 <= 13'd4096));

  aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> (m_axi_awsize == 3'd4) && (m_axi_awburst == 2'b01) &&
      (m_axi_awaddr[3:0] == 4'd0) &&
      ({1'b0, m_axi_awaddr[11:0]} + ({5'd0, m_axi_awlen} + 13'd1) * 13'd16 <= 13'd4096));

  // L2 line reads are 4 beats at a 64-byte boundary, IDs 0 to 3
  l2_line_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arid[2] |-> (m_axi_arlen == 8'd3) && (m_axi_araddr[5:0] == 6'd0) &&
      (m_axi_arid[3] == 1'b0));

  write_ids :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> (m_axi_awid[3:2] == 2'b01));

  no_x_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {m_axi_arvalid, m_axi_awvalid, m_axi_wvalid, m_axi_rready, m_axi_bready}
  ));

  // ===========================================================================
  // Outstanding transactions and response routing
  // ===========================================================================
  int read_open  [16];
  int write_open [16];
  int total_open;
  int read_beats [16];
  int read_len   [16][$];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int id = 0; id < 16; id++) begin
        read_open[id]  = 0;
        write_open[id] = 0;
        read_beats[id] = 0;
        read_len[id].delete();
      end
      total_open = 0;
    end else begin
      if (m_axi_arvalid && m_axi_arready) begin
        read_open[m_axi_arid]++;
        read_len[m_axi_arid].push_back(int'(m_axi_arlen) + 1);
        total_open++;
      end
      if (m_axi_awvalid && m_axi_awready) begin
        write_open[m_axi_awid]++;
        total_open++;
      end
      if (m_axi_rvalid && m_axi_rready) begin
        if (read_open[m_axi_rid] == 0) $error("R beat for ID %0d with no read open", m_axi_rid);
        read_beats[m_axi_rid]++;
        if ((read_len[m_axi_rid].size() != 0) &&
            (m_axi_rlast != (read_beats[m_axi_rid] == read_len[m_axi_rid][0])))
          $error(
              "RLAST on beat %0d of %0d for ID %0d",
              read_beats[m_axi_rid],
              read_len[m_axi_rid][0],
              m_axi_rid
          );
        if (m_axi_rlast) begin
          if (read_len[m_axi_rid].size() != 0) void'(read_len[m_axi_rid].pop_front());
          read_open[m_axi_rid]--;
          read_beats[m_axi_rid] = 0;
          total_open--;
        end
      end
      if (m_axi_bvalid && m_axi_bready) begin
        if (write_open[m_axi_bid] == 0) $error("B for ID %0d with no write open", m_axi_bid);
        write_open[m_axi_bid]--;
        total_open--;
      end
      if (total_open > 8) $error("%0d AXI transactions outstanding", total_open);
    end
  end

  // an L2 ID is reused only after its line has come back
  l2_id_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arid[2] |-> read_open[m_axi_arid] == 0);

endmodule

bind rdn_axi_master rdn_axi_sva u_axi_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awsize (m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_bid    (m_axi_bid),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .m_axi_arid   (m_axi_arid),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arsize (m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rid    (m_axi_rid),
    .m_axi_rlast  (m_axi_rlast),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready)
);
