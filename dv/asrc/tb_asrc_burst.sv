// =============================================================================
// tb_asrc_burst.sv : converter event latency with same-cycle events
// =============================================================================
`timescale 1ps / 1ps
`include "rdn_defs.vh"
`define ASRC_FINAL

// The script sends the input and output events of all sixteen channels in
// one cycle. The latency of an output event is taken to the cycle in which
// each group offers its frame, which follows the last push of the group's
// four samples by the offer register, so it bounds the latency of every
// channel from above. Mark 1 of the script ends the lock of all sixteen.
module tb_asrc_burst;

`include "tb_asrc_body.svh"

  localparam int OUT_PORT = 1;

  // ===========================================================================
  // Latency bound
  // ===========================================================================
  int latency_bound = 2500;
  initial void'($value$plusargs("latency_bound=%d", latency_bound));

  // ===========================================================================
  // Output event to frame on offer
  // ===========================================================================
  longint event_cycle = 0;
  bit     waiting[4];
  longint worst[2];
  int     frames[2];
  int     phase = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int g = 0; g < 4; g++) begin
        if (waiting[g] && m_out_valid[g] && (out_pos[g] == 0)) begin
          automatic longint latency = cycles - event_cycle;
          waiting[g] = 1'b0;
          frames[phase]++;
          if (latency > worst[phase]) worst[phase] = latency;
          if (latency > latency_bound)
            fail($sformatf("group %0d: frame offered %0d cycles after its output event, bound %0d", g,
                           latency, latency_bound));
        end
      end
      if (frame_event[OUT_PORT]) begin
        for (int g = 0; g < 4; g++) begin
          if (waiting[g]) fail($sformatf("group %0d: no frame between two output events", g));
          waiting[g] = active[4*g];
        end
        event_cycle = cycles;
      end
    end
  end

  always @(posedge clk) if (rst_n && (script_mark == 1)) phase = 1;

  task automatic tb_final();
    $display("latency, output event to frame offered: %0d cycles at most over %0d frames up to the lock,",
             worst[0], frames[0]);
    $display("latency, output event to frame offered: %0d cycles at most over %0d frames once locked",
             worst[1], frames[1]);
    if ((frames[0] == 0) || (frames[1] == 0)) fail("latency: no frame measured in a phase");
  endtask

endmodule
