// =============================================================================
// rdn_cover_asrc.sv : cover points of the converter channel states
// =============================================================================
`include "rdn_asrc_regs.vh"

// Sampled when the event processor writes a channel's state back, so every
// change of state or form is seen once with its old and new value.
module rdn_cover_asrc_state (
    input logic       clk,
    input logic       rst_n,
    input logic       store,
    input logic [2:0] old_state,
    input logic [2:0] new_state,
    input logic       old_form,
    input logic       new_form,
    input logic       output_event,
    input logic       loss,
    input logic       range_set,
    input logic       refused
);

  localparam logic [2:0] WAIT = `RDN_ASRC_WAIT;
  localparam logic [2:0] ACQ = `RDN_ASRC_ACQ;
  localparam logic [2:0] LOCKED = `RDN_ASRC_LOCKED;
  localparam logic [2:0] MUTE = `RDN_ASRC_MUTE;
  localparam logic [2:0] HOLD = `RDN_ASRC_HOLD;

  // ===========================================================================
  // States in each form
  // ===========================================================================
  covergroup cg_asrc_state with function sample (bit [2:0] state, bit form);
    cp_state : coverpoint state {
      bins wait_s = {WAIT};
      bins acq = {ACQ};
      bins locked = {LOCKED};
      bins mute = {MUTE};
      bins hold = {HOLD};
    }
    cp_form : coverpoint form {
      bins direct = {1'b0};
      bins transposed = {1'b1};
    }
    x_state_form : cross cp_state, cp_form;
  endgroup

  cg_asrc_state u_state = new;

  always @(posedge clk) begin
    if (rst_n && store) u_state.sample(new_state, new_form);
  end

  // ===========================================================================
  // Transitions
  // ===========================================================================
  function automatic logic move(input logic [2:0] from, input logic [2:0] to);
    return store && old_state == from && new_state == to;
  endfunction

  default clocking @(posedge clk); endclocking
  default disable iff (!rst_n);

  c_asrc_wait_acq_direct     : cover property (move(WAIT, ACQ) && !new_form);
  c_asrc_wait_acq_transposed : cover property (move(WAIT, ACQ) && new_form);
  c_asrc_form_to_direct      : cover property (move(WAIT, ACQ) && old_form && !new_form);
  c_asrc_form_to_transposed  : cover property (move(WAIT, ACQ) && !old_form && new_form);
  c_asrc_acq_locked          : cover property (move(ACQ, LOCKED));
  c_asrc_acq_wait            : cover property (move(ACQ, WAIT));
  c_asrc_locked_mute         : cover property (move(LOCKED, MUTE));
  c_asrc_locked_hold         : cover property (move(LOCKED, HOLD));
  c_asrc_locked_wait         : cover property (move(LOCKED, WAIT));
  c_asrc_mute_wait           : cover property (move(MUTE, WAIT));
  c_asrc_mute_hold           : cover property (move(MUTE, HOLD));
  c_asrc_hold_wait           : cover property (move(HOLD, WAIT));

  // ACQ to HOLD is never written back. The gain is zero in ACQ, so a channel
  // that loses its input there ramps to zero in the same event and is stored
  // in WAIT. The loss is covered as ACQ to WAIT at an output event.
  c_asrc_acq_in_lost  : cover property (move(ACQ, WAIT) && loss && output_event);
  c_asrc_acq_out_lost : cover property (move(ACQ, WAIT) && loss && !output_event);
  c_asrc_acq_range    : cover property (move(ACQ, WAIT) && range_set);

  // ratio below the rated range at the form choice, so no lock
  c_asrc_range_refused : cover property (refused);

endmodule

bind rdn_asrc_proc rdn_cover_asrc_state u_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .store       (store_en),
    .old_state   (ch_state[job_channel*3+:3]),
    .new_state   (state),
    .old_form    (ch_form[job_channel]),
    .new_form    (form),
    .output_event(u_seq.output_reg),
    .loss        (status_bits[`RDN_ASRC_EV_LOSS]),
    .range_set   (status_bits[`RDN_ASRC_EV_RANGE]),
    // P_ACQUIRE and S0_MIN of the sequencer
    .refused     (u_seq.pstate_reg == 5'd23 && acq_step < 25'h040_0000)
);

module rdn_cover_asrc_reset (
    input logic clk,
    input logic rst_n,
    input logic reset_write,
    input logic enabled
);

  c_reset_asrc_channel : cover property (@(posedge clk) disable iff (!rst_n) reset_write && enabled);

endmodule

bind rdn_asrc_regs rdn_cover_asrc_reset u_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .reset_write(channel_write && sel_reg == `RDN_ASRC_CH_CTRL && rb_wstrb[0] &&
                 rb_wdata[`RDN_ASRC_CTRL_RESET] && !reset_reg[sel]),
    .enabled    (enable_reg[sel])
);

// =============================================================================
// Lane jobs of both filters, and the repairs of failed and corrected taps
// =============================================================================
module rdn_cover_asrc_lane (
    input logic       clk,
    input logic       rst_n,
    input logic       start,
    input logic [1:0] job_kind,
    input logic       fix_log,
    input logic       fix_write,
    input logic       fix_bad,
    input logic       copy_marked,
    input logic       sum_marked,
    input logic       decimator_muted
);

  default clocking @(posedge clk); endclocking
  default disable iff (!rst_n);

  c_asrc_job_direct : cover property (start && job_kind == `RDN_ASRC_JOB_DIRECT);
  c_asrc_job_spread : cover property (start && job_kind == `RDN_ASRC_JOB_SPREAD);
  c_asrc_job_emit   : cover property (start && job_kind == `RDN_ASRC_JOB_EMIT);
  c_asrc_job_half   : cover property (start && job_kind == `RDN_ASRC_JOB_HALF);

  c_asrc_repair_logged    : cover property (fix_log);
  c_asrc_repair_marked    : cover property (fix_write && fix_bad);
  c_asrc_repair_corrected : cover property (fix_write && !fix_bad);

  c_asrc_half_copy_marked  : cover property (copy_marked);
  c_asrc_half_sum_marked   : cover property (sum_marked);
  c_asrc_decimator_muted   : cover property (decimator_muted);

endmodule

bind rdn_asrc_lane rdn_cover_asrc_lane u_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .start          (start),
    .job_kind       (job_kind),
    .fix_log        (fix_log),
    .fix_write      (!fix_empty && write_done),
    .fix_bad        (fix_bad),
    // L_RESULT of the lane, writing the copied or the computed sample
    .copy_marked    (state_reg == 5'd19 && inner_reg[0] && mid_bad_reg && write_done),
    .sum_marked     (state_reg == 5'd19 && !inner_reg[0] && sum_bad_reg && write_done),
    // L_ROUND of a decimation
    .decimator_muted(state_reg == 5'd12 && is_emit && sum_bad_reg)
);

// =============================================================================
// Lock held one short of the count until the history is full
// =============================================================================
module rdn_cover_asrc_fill (
    input logic clk,
    input logic rst_n,
    input logic held,
    input logic form
);

  default clocking @(posedge clk); endclocking
  default disable iff (!rst_n);

  c_asrc_lock_waits_fill_direct     : cover property (held && !form);
  c_asrc_lock_waits_fill_transposed : cover property (held && form);

endmodule

bind rdn_asrc_seq rdn_cover_asrc_fill u_cover_fill (
    .clk  (clk),
    .rst_n(rst_n),
    // P_LOCK in ACQ with the count due and the history short
    .held (pstate_reg == 5'd13 && is_acq && !step_outside && !step_past && error_small &&
           lock_next == cfg_lock_count && !filled),
    .form (form_reg)
);
