// =============================================================================
// rdn_l2_sva.sv : L2 handshakes and MSHR invariants
// =============================================================================

`include "rdn_defs.vh"

module rdn_l2_sva (
    input         clk,
    input         rst_n,
    input         l1_req_valid,
    input         l1_req_ready,
    input [ 25:0] l1_req_addr,
    input [  1:0] l1_req_kind,
    input         l1_rsp_valid,
    input         l1_rsp_beat,
    input [  1:0] l1_rsp_status,
    input         l1_fault_valid,
    input         report_pend_reg,
    input         l1_cmd_valid,
    input         l1_cmd_ready,
    input [  2:0] l1_cmd_op,
    input         l1_cmd_force,
    input [ 25:0] l1_cmd_addr,
    input         l1_cmd_done,
    input         l2_ar_valid,
    input         l2_ar_ready,
    input [  1:0] l2_ar_id,
    input [ 31:0] l2_ar_addr,
    input         l2_r_valid,
    input         l2_r_ready,
    input [  1:0] l2_r_id,
    input         l2_r_last,
    input [  3:0] mshr_busy,
    input [103:0] mshr_line,
    input [  7:0] mshr_way,
    input         c_valid_reg,
    input [  3:0] reserved,
    input [  3:0] set_valid,
    input [  3:0] set_refetch,
    input [  3:0] set_lock,
    input [  3:0] set_pin,
    input         c_go,
    input         fire_alloc,
    input         rb_req,
    input         rb_ack
);

  // ===========================================================================
  // L1 link
  // ===========================================================================
  l1_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      l1_req_valid && !l1_req_ready |=> l1_req_valid && $stable(
      {l1_req_addr, l1_req_kind}
  ));

  // two beats back to back with one status
  rsp_second_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      l1_rsp_valid && !l1_rsp_beat |=> l1_rsp_valid && l1_rsp_beat && $stable(
      l1_rsp_status
  ));

  rsp_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n) l1_rsp_valid && l1_rsp_beat |-> $past(
      l1_rsp_valid && !l1_rsp_beat
  ));

  // a response only for the one request L1 has outstanding
  bit l1_open;
  always @(posedge clk) begin
    if (!rst_n) l1_open <= 1'b0;
    else if (l1_req_valid && l1_req_ready) l1_open <= 1'b1;
    else if (l1_rsp_valid && l1_rsp_beat) l1_open <= 1'b0;
  end

  rsp_requested :
  assert property (@(posedge clk) disable iff (!rst_n) l1_rsp_valid |-> l1_open);

  one_request :
  assert property (@(posedge clk) disable iff (!rst_n) l1_req_ready |-> !l1_open);

  // ===========================================================================
  // L1 commands held, one outstanding until done
  // ===========================================================================
  bit cmd_open;
  always @(posedge clk) begin
    if (!rst_n) cmd_open <= 1'b0;
    else if (l1_cmd_valid && l1_cmd_ready) cmd_open <= 1'b1;
    else if (l1_cmd_done) cmd_open <= 1'b0;
  end

  cmd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      l1_cmd_valid && !l1_cmd_ready |=> l1_cmd_valid &&
      $stable(
      {l1_cmd_op, l1_cmd_force, l1_cmd_addr}
  ));

  // one bus error report waits at a time
  report_single :
  assert property (@(posedge clk) disable iff (!rst_n) l1_fault_valid |-> !report_pend_reg);

  cmd_one_open :
  assert property (@(posedge clk) disable iff (!rst_n) l1_cmd_valid |-> !cmd_open);

  // ===========================================================================
  // One line per AXI ID
  // ===========================================================================
  bit [3:0] id_open;
  always @(posedge clk) begin
    if (!rst_n) begin
      id_open <= 4'd0;
    end else begin
      if (l2_ar_valid && l2_ar_ready) id_open[l2_ar_id] <= 1'b1;
      if (l2_r_valid && l2_r_ready && l2_r_last) id_open[l2_r_id] <= 1'b0;
    end
  end

  ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      l2_ar_valid && !l2_ar_ready |=> l2_ar_valid && $stable(
      {l2_ar_id, l2_ar_addr}
  ));

  ar_id_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      l2_ar_valid |-> !id_open[l2_ar_id] && mshr_busy[l2_ar_id]);

  ar_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) l2_ar_valid |-> l2_ar_addr[5:0] == 6'd0);

  r_for_open_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      l2_r_valid && l2_r_ready |-> id_open[l2_r_id]);

  // ===========================================================================
  // MSHR invariants
  // ===========================================================================
  function automatic bit mshr_distinct(input [3:0] busy, input [103:0] line, input [7:0] way);
    mshr_distinct = 1'b1;
    for (int a = 0; a < 4; a++) begin
      for (int b = a + 1; b < 4; b++) begin
        if (busy[a] && busy[b]) begin
          if (line[a*26+:26] == line[b*26+:26]) mshr_distinct = 1'b0;
          if ((line[a*26+:9] == line[b*26+:9]) && (way[a*2+:2] == way[b*2+:2]))
            mshr_distinct = 1'b0;
        end
      end
    end
  endfunction

  // every line has at most one MSHR, and no way is reserved twice
  mshr_unique :
  assert property (@(posedge clk) disable iff (!rst_n) mshr_distinct(
      mshr_busy, mshr_line, mshr_way
  ));

  // a reserved way never holds a valid line
  reserved_not_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      c_valid_reg |-> (reserved & set_valid) == 4'd0);

  // at most three lock or pin owners in a set
  owned_limit :
  assert property (@(posedge clk) disable iff (!rst_n) c_valid_reg |-> ($countones(
      set_lock | set_pin
  ) <= 3));

  // lock and pin only on lines that are held or being refetched
  owned_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      c_valid_reg |-> ((set_lock | set_pin) & ~(set_valid | set_refetch | reserved)) == 4'd0);

  alloc_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) fire_alloc |-> !(&mshr_busy));

  // no register bus answer in the request's first cycle
  rb_late_ack :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(rb_req) |-> !rb_ack);

  // ===========================================================================
  // Cover points
  // ===========================================================================
  cover_four_misses :
  cover property (@(posedge clk) disable iff (!rst_n) &mshr_busy);

  cover_poisoned :
  cover property (@(posedge clk) disable iff (!rst_n)
      l1_rsp_valid && (l1_rsp_status == `RDN_FILL_POISONED));

  cover_bus_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      l1_rsp_valid && (l1_rsp_status == `RDN_FILL_BUS_ERROR));

  cover_corrected :
  cover property (@(posedge clk) disable iff (!rst_n)
      l1_rsp_valid && (l1_rsp_status == `RDN_FILL_CORRECTED));

  cover_three_owned :
  cover property (@(posedge clk) disable iff (!rst_n) c_valid_reg && ($countones(
      set_lock | set_pin
  ) == 3));

endmodule

bind rdn_l2 rdn_l2_sva u_l2_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .l1_req_valid (l1_req_valid),
    .l1_req_ready (l1_req_ready),
    .l1_req_addr  (l1_req_addr),
    .l1_req_kind  (l1_req_kind),
    .l1_rsp_valid (l1_rsp_valid),
    .l1_rsp_beat  (l1_rsp_beat),
    .l1_rsp_status(l1_rsp_status),
    .l1_fault_valid (l1_fault_valid),
    .report_pend_reg(u_events.report_pend_reg),
    .l1_cmd_valid (l1_cmd_valid),
    .l1_cmd_ready (l1_cmd_ready),
    .l1_cmd_op    (l1_cmd_op),
    .l1_cmd_force (l1_cmd_force),
    .l1_cmd_addr  (l1_cmd_addr),
    .l1_cmd_done  (l1_cmd_done),
    .l2_ar_valid  (l2_ar_valid),
    .l2_ar_ready  (l2_ar_ready),
    .l2_ar_id     (l2_ar_id),
    .l2_ar_addr   (l2_ar_addr),
    .l2_r_valid   (l2_r_valid),
    .l2_r_ready   (l2_r_ready),
    .l2_r_id      (l2_r_id),
    .l2_r_last    (l2_r_last),
    .mshr_busy    (mshr_busy),
    .mshr_line    (mshr_line),
    .mshr_way     (mshr_way),
    .c_valid_reg  (u_lookup.c_valid_reg),
    .reserved     (u_lookup.reserved),
    .set_valid    (set_valid),
    .set_refetch  (set_refetch),
    .set_lock     (set_lock),
    .set_pin      (set_pin),
    .c_go         (c_go),
    .fire_alloc   (u_lookup.fire_alloc),
    .rb_req       (rb_req),
    .rb_ack       (rb_ack)
);
