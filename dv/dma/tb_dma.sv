// =============================================================================
// tb_dma.sv : audio DMA testbench with port, DMEM and AXI models
// =============================================================================
`timescale 1ps / 1ps
`include "rdn_defs.vh"
`include "rdn_dma_regs.vh"

module tb_dma;

  localparam int CLK_HALF = 1389;
  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam logic [19:0] WIN = 20'h08000;
  localparam int DMEM_WORDS = 32768;
  localparam int AXI_WORDS = 16384;

  // ===========================================================================
  // Clock, reset, seed and failure count
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #(CLK_HALF) clk = !clk;

  int unsigned seed = 1;
  int errors = 0;
  longint cycles = 0;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      errors++;
      $error("watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
      $finish;
    end
  end

  function automatic int rnd(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic        rb_req = 1'b0;
  logic        rb_write = 1'b0;
  logic [19:0] rb_addr = '0;
  logic [31:0] rb_wdata = '0;
  logic [ 3:0] rb_wstrb = '0;
  logic        rb_ack;
  logic [31:0] rb_rdata;
  logic        rb_err;

  logic [  7:0] s_ep_valid;
  logic [  7:0] s_ep_ready;
  logic [255:0] s_ep_data;
  logic [  7:0] s_ep_par;
  logic [  7:0] s_ep_last;
  logic [  7:0] m_ep_valid;
  logic [  7:0] m_ep_ready;
  logic [  7:0] m_ep_closed;
  logic [255:0] m_ep_data;
  logic [  7:0] m_ep_par;
  logic [  7:0] m_ep_last;

  logic        dma_req_valid;
  logic        dma_req_ready;
  logic        dma_req_write;
  logic [14:0] dma_req_addr;
  logic [63:0] dma_req_wdata;
  logic [ 7:0] dma_req_mask;
  logic        dma_rsp_valid;
  logic [63:0] dma_rsp_data;
  logic [ 1:0] dma_rsp_err;

  logic         dma_ar_valid;
  logic         dma_ar_ready;
  logic [  1:0] dma_ar_id;
  logic [ 31:0] dma_ar_addr;
  logic [  7:0] dma_ar_len;
  logic         dma_r_valid;
  logic         dma_r_ready;
  logic [  1:0] dma_r_id;
  logic [127:0] dma_r_data;
  logic [  1:0] dma_r_resp;
  logic         dma_r_last;
  logic         dma_aw_valid;
  logic         dma_aw_ready;
  logic [  1:0] dma_aw_id;
  logic [ 31:0] dma_aw_addr;
  logic [  7:0] dma_aw_len;
  logic         dma_w_valid;
  logic         dma_w_ready;
  logic [127:0] dma_w_data;
  logic [ 15:0] dma_w_strb;
  logic         dma_w_last;
  logic         dma_b_valid;
  logic         dma_b_ready;
  logic [  1:0] dma_b_id;
  logic [  1:0] dma_b_resp;

  logic        err_valid;
  logic        err_uncorr;
  logic [ 7:0] err_synd;
  logic [31:0] err_addr;
  logic [15:0] irq;

  rdn_dma dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .rb_req       (rb_req),
      .rb_write     (rb_write),
      .rb_addr      (rb_addr),
      .rb_wdata     (rb_wdata),
      .rb_wstrb     (rb_wstrb),
      .rb_ack       (rb_ack),
      .rb_rdata     (rb_rdata),
      .rb_err       (rb_err),
      .s_ep_valid   (s_ep_valid),
      .s_ep_ready   (s_ep_ready),
      .s_ep_data    (s_ep_data),
      .s_ep_par     (s_ep_par),
      .s_ep_last    (s_ep_last),
      .m_ep_valid   (m_ep_valid),
      .m_ep_ready   (m_ep_ready),
      .m_ep_closed  (m_ep_closed),
      .m_ep_data    (m_ep_data),
      .m_ep_par     (m_ep_par),
      .m_ep_last    (m_ep_last),
      .dma_req_valid(dma_req_valid),
      .dma_req_ready(dma_req_ready),
      .dma_req_write(dma_req_write),
      .dma_req_addr (dma_req_addr),
      .dma_req_wdata(dma_req_wdata),
      .dma_req_mask (dma_req_mask),
      .dma_rsp_valid(dma_rsp_valid),
      .dma_rsp_data (dma_rsp_data),
      .dma_rsp_err  (dma_rsp_err),
      .dma_ar_valid (dma_ar_valid),
      .dma_ar_ready (dma_ar_ready),
      .dma_ar_id    (dma_ar_id),
      .dma_ar_addr  (dma_ar_addr),
      .dma_ar_len   (dma_ar_len),
      .dma_r_valid  (dma_r_valid),
      .dma_r_ready  (dma_r_ready),
      .dma_r_id     (dma_r_id),
      .dma_r_data   (dma_r_data),
      .dma_r_resp   (dma_r_resp),
      .dma_r_last   (dma_r_last),
      .dma_aw_valid (dma_aw_valid),
      .dma_aw_ready (dma_aw_ready),
      .dma_aw_id    (dma_aw_id),
      .dma_aw_addr  (dma_aw_addr),
      .dma_aw_len   (dma_aw_len),
      .dma_w_valid  (dma_w_valid),
      .dma_w_ready  (dma_w_ready),
      .dma_w_data   (dma_w_data),
      .dma_w_strb   (dma_w_strb),
      .dma_w_last   (dma_w_last),
      .dma_b_valid  (dma_b_valid),
      .dma_b_ready  (dma_b_ready),
      .dma_b_id     (dma_b_id),
      .dma_b_resp   (dma_b_resp),
      .err_valid    (err_valid),
      .err_uncorr   (err_uncorr),
      .err_synd     (err_synd),
      .err_addr     (err_addr),
      .irq          (irq)
  );

  // ===========================================================================
  // Register bus
  // ===========================================================================
  task automatic reg_access(input bit write, input logic [11:0] offset, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit err);
    @(posedge clk);
    rb_req   <= 1'b1;
    rb_write <= write;
    rb_addr  <= WIN | {8'd0, offset};
    rb_wdata <= wdata;
    rb_wstrb <= 4'hF;
    do @(posedge clk); while (!rb_ack);
    rdata = rb_rdata;
    err   = rb_err;
    rb_req <= 1'b0;
  endtask

  function automatic logic [11:0] ch_reg(int ch, logic [4:0] field);
    return `RDN_DMA_CH_BASE + 12'(ch) * `RDN_DMA_CH_STRIDE + {7'd0, field};
  endfunction

  task automatic ch_write(int ch, logic [4:0] field, logic [31:0] value, bit expect_err = 1'b0);
    logic [31:0] rdata;
    bit err;
    reg_access(1'b1, ch_reg(ch, field), value, rdata, err);
    if (err !== expect_err) begin errors++; $error("channel %0d write 0x%02h: rb_err %0b", ch, field, err); end
  endtask

  task automatic ch_read(int ch, logic [4:0] field, output logic [31:0] value, input bit expect_err = 1'b0);
    bit err;
    reg_access(1'b0, ch_reg(ch, field), 32'd0, value, err);
    if (err !== expect_err) begin errors++; $error("channel %0d read 0x%02h: rb_err %0b", ch, field, err); end
  endtask

  // ===========================================================================
  // DMEM stalls armed on a channel event
  // ===========================================================================
  // An armed stall closes the port from the cycle after its event: a fetch
  // of the third descriptor of the restart ring starts, a write-back
  // starts, the port takes the OWN word of a write-back or the last DMEM
  // write of a job, or a job is issued on the second descriptor with at most
  // stall_left frames left.
  localparam int RESTART_RING = 32'h5040;
  localparam int STALL_FETCH = 1;
  localparam int STALL_WB = 2;
  localparam int STALL_JOB = 3;
  localparam int STALL_PORT = 4;
  localparam int STALL_FRAME = 5;
  int stall_chan = -1;
  int stall_event = 0;
  int stall_left = 0;
  bit stall_seen = 1'b0;

  function automatic bit stall_due();
    if (stall_chan < 0) return 1'b0;
    case (stall_event)
      STALL_FETCH:
      return dut.u_desc.de_start && dut.u_desc.de_pick == 4'(stall_chan) && !dut.need_wb_reg[stall_chan] &&
             dut.fetch_addr_reg[stall_chan] == 14'((RESTART_RING + 32) >> 4);
      STALL_WB: return dut.u_desc.de_start && dut.u_desc.de_pick == 4'(stall_chan) && dut.need_wb_reg[stall_chan];
      STALL_PORT:
      return dut.u_desc.de_state_reg == 3'd5 && dut.de_req_ready && dut.u_desc.de_chan_reg == 4'(stall_chan);
      STALL_FRAME:
      return dut.u_mover.drain_dmem_done && dut.u_mover.chan_reg[dut.u_mover.drain_entry] == 4'(stall_chan);
      default:
      return dut.job_valid_reg && dut.job_chan_reg == 4'(stall_chan) &&
             dut.cur_addr_reg[stall_chan] == 14'((RESTART_RING + 16) >> 4) &&
             int'(dut.cur_left_reg[stall_chan]) <= stall_left;
    endcase
  endfunction

  // ===========================================================================
  // DMEM port model: in-order responses, random stalls, poisoned words
  // ===========================================================================
  logic [63:0] dmem[DMEM_WORDS];
  bit dmem_poison[int];
  int dmem_writes[int];
  typedef struct {
    logic [63:0] data;
    logic [1:0]  err;
    int          due;
  } dmem_rsp_t;
  dmem_rsp_t dmem_q[$];
  int dmem_ready_pct = 80;

  // dmem_hold stalls every request for that many cycles
  int dmem_hold = 0;

  always @(posedge clk) begin
    automatic bit ready = (rnd(1, 100) <= dmem_ready_pct);
    if (stall_due()) stall_seen = 1'b1;
    if (stall_seen) begin
      dmem_ready_pct = 0;
      stall_chan = -1;
      stall_seen = 1'b0;
      ready = 1'b0;
    end
    dma_req_ready <= ready && (dmem_hold == 0);
    if (dmem_hold > 0) dmem_hold--;
  end

  always @(posedge clk) begin
    dma_rsp_valid <= 1'b0;
    dma_rsp_data  <= '0;
    dma_rsp_err   <= '0;
    if (rst_n && dma_req_valid && dma_req_ready) begin
      automatic int word = int'(dma_req_addr);
      if (dma_req_write) begin
        for (int b = 0; b < 8; b++) if (dma_req_mask[b]) dmem[word][b*8+:8] = dma_req_wdata[b*8+:8];
        dmem_writes[word] = int'(cycles);
      end else begin
        dmem_rsp_t r;
        r.data = dmem[word];
        r.err  = dmem_poison.exists(word) ? `RDN_DMEM_ERR_UNCORR : `RDN_DMEM_ERR_NONE;
        r.due  = int'(cycles) + rnd(1, 3);
        if (dmem_q.size() > 0 && dmem_q[$].due > r.due) r.due = dmem_q[$].due;
        dmem_q.push_back(r);
      end
    end
    if (dmem_q.size() > 0 && dmem_q[0].due <= int'(cycles)) begin
      automatic dmem_rsp_t r = dmem_q.pop_front();
      dma_rsp_valid <= 1'b1;
      dma_rsp_data  <= r.data;
      dma_rsp_err   <= r.err;
    end
  end

  // ===========================================================================
  // AXI memory model: responses reordered across IDs, error windows
  // ===========================================================================
  logic [127:0] axi_mem[AXI_WORDS];
  int axi_err_lo = -1;
  int axi_err_hi = -1;
  int axi_outstanding = 0;
  int axi_max_outstanding = 0;
  int axi_ready_pct = 70;

  typedef struct {
    int id;
    int addr;
    int beats;
    int due;
  } axi_read_t;
  axi_read_t ar_q[$];

  typedef struct {
    int id;
    int addr;
    int beats;
  } axi_write_t;
  axi_write_t aw_q[$];
  int b_pending_id[$];
  int b_pending_resp[$];
  int w_beat = 0;
  bit w_watch = 1'b0;
  int w_zero_beats = 0;
  int w_strobe_beats = 0;

  function automatic bit axi_bad(int addr);
    return addr >= axi_err_lo && addr < axi_err_hi;
  endfunction

  always @(posedge clk) begin
    dma_ar_ready <= (rnd(1, 100) <= axi_ready_pct);
    dma_aw_ready <= (rnd(1, 100) <= axi_ready_pct);
    dma_w_ready  <= (rnd(1, 100) <= axi_ready_pct);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      dma_r_valid <= 1'b0;
      dma_b_valid <= 1'b0;
    end else begin
      // read addresses
      if (dma_ar_valid && dma_ar_ready) begin
        axi_read_t r;
        r.id = int'(dma_ar_id);
        r.addr = int'(dma_ar_addr);
        r.beats = int'(dma_ar_len) + 1;
        r.due = int'(cycles) + rnd(2, 12);
        if (dma_ar_addr[3:0] != 0) begin errors++; $error("AR address not beat aligned"); end
        ar_q.push_back(r);
        axi_outstanding++;
      end

      // read data, from any ready burst, one beat a cycle
      if (dma_r_valid && dma_r_ready) dma_r_valid <= 1'b0;
      if (!dma_r_valid || dma_r_ready) begin
        automatic int pick = -1;
        foreach (ar_q[i]) if (pick < 0 && ar_q[i].due <= int'(cycles) && rnd(0, 1) == 1) pick = i;
        if (pick < 0 && ar_q.size() > 0 && ar_q[0].due <= int'(cycles)) pick = 0;
        // bursts of one ID stay in order
        if (pick > 0) for (int i = 0; i < pick; i++) if (ar_q[i].id == ar_q[pick].id) pick = i;
        if (pick >= 0) begin
          dma_r_valid <= 1'b1;
          dma_r_id    <= 2'(ar_q[pick].id);
          dma_r_data  <= axi_mem[(ar_q[pick].addr / 16) % AXI_WORDS];
          dma_r_resp  <= axi_bad(ar_q[pick].addr) ? `RDN_AXI_RESP_SLVERR : `RDN_AXI_RESP_OKAY;
          dma_r_last  <= (ar_q[pick].beats == 1);
          if (ar_q[pick].beats == 1) begin
            ar_q.delete(pick);
            axi_outstanding--;
          end else begin
            ar_q[pick].beats--;
            ar_q[pick].addr += 16;
          end
        end
      end

      // write addresses and data
      if (dma_aw_valid && dma_aw_ready) begin
        axi_write_t w;
        w.id = int'(dma_aw_id);
        w.addr = int'(dma_aw_addr);
        w.beats = int'(dma_aw_len) + 1;
        aw_q.push_back(w);
        axi_outstanding++;
      end
      if (w_watch && dut.resetting_reg[2] && dma_w_valid && dma_w_ready) begin
        // only a beat already offered when the reset came keeps its strobes
        if (dma_w_strb != 0) begin
          w_strobe_beats++;
          if (w_strobe_beats > 1) begin errors++; $error("W beat with strobes after the channel reset"); end
        end else begin
          w_zero_beats++;
        end
      end
      if (dma_w_valid && dma_w_ready) begin
        if (aw_q.size() == 0) begin
          errors++;
          $error("W beat without a write address");
        end else begin
          automatic int word = ((aw_q[0].addr / 16) + w_beat) % AXI_WORDS;
          for (int b = 0; b < 16; b++) if (dma_w_strb[b]) axi_mem[word][b*8+:8] = dma_w_data[b*8+:8];
          w_beat++;
          if (dma_w_last !== (w_beat == aw_q[0].beats)) begin errors++; $error("WLAST on beat %0d of %0d", w_beat, aw_q[0].beats); end
          if (w_beat == aw_q[0].beats) begin
            b_pending_id.push_back(aw_q[0].id);
            b_pending_resp.push_back(axi_bad(aw_q[0].addr) ? 2 : 0);
            void'(aw_q.pop_front());
            w_beat = 0;
          end
        end
      end

      // write responses
      if (dma_b_valid && dma_b_ready) dma_b_valid <= 1'b0;
      if ((!dma_b_valid || dma_b_ready) && b_pending_id.size() > 0 && rnd(0, 2) == 0) begin
        dma_b_valid <= 1'b1;
        dma_b_id    <= 2'(b_pending_id.pop_front());
        dma_b_resp  <= 2'(b_pending_resp.pop_front());
        axi_outstanding--;
      end
      if (axi_outstanding > axi_max_outstanding) axi_max_outstanding = axi_outstanding;
    end
  end

  // ===========================================================================
  // Port models: frame sources and sinks with four-frame FIFOs
  // ===========================================================================
  int src_width[8];
  int src_period[8];
  bit src_on[8];
  int src_next_id[8];
  int src_pos[8];
  int src_timer[8];
  int src_queued[8];
  int src_port_drops[8];

  // A port reset cuts a frame after the sample at src_cut_at, or withdraws
  // an offer that a job of channel src_withdraw_chan waits to fill. The rest
  // of that frame is lost and the source offers nothing for a while.
  int src_cut_at[8];
  int src_withdraw_chan[8];
  int src_withdraw_quiet[8];
  bit src_withdraw_behind[8];

  // A source that breaks the endpoint rule drops valid for a while after the
  // sample at src_starve_at, with no reset, and then offers the rest.
  int src_starve_at[8];
  int src_quiet[8];
  int src_cuts[8];
  int src_cut_ids[8][$];

  function automatic bit job_waits_fill(int ch);
    if (dut.job_valid_reg && dut.job_chan_reg == 4'(ch)) return 1'b1;
    for (int k = 0; k < 4; k++) begin
      automatic int e = (int'(dut.u_mover.fill_ptr_reg) + k) % 4;
      if (k < int'(3'(dut.u_mover.alloc_ptr_reg - dut.u_mover.fill_ptr_reg)) &&
          dut.u_mover.chan_reg[e] == 4'(ch))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // a job of the channel waits behind an entry that fills from DMEM
  function automatic bit job_waits_behind(int ch);
    automatic int fill_e = int'(dut.u_mover.fill_ptr_reg[1:0]);
    automatic int queued = int'(3'(dut.u_mover.alloc_ptr_reg - dut.u_mover.fill_ptr_reg));
    if (queued < 2 || dut.u_mover.src_reg[fill_e] != `RDN_DMA_END_DMEM) return 1'b0;
    for (int k = 1; k < queued; k++)
      if (dut.u_mover.chan_reg[(fill_e + k) % 4] == 4'(ch)) return 1'b1;
    return 1'b0;
  endfunction

  task automatic src_lose_frame(int ep);
    src_cut_ids[ep].push_back(src_next_id[ep]);
    src_queued[ep]--;
    src_next_id[ep]++;
    src_pos[ep] = 0;
    src_quiet[ep] = 200;
    src_cuts[ep]++;
  endtask

  function automatic logic [31:0] sample_word(int ep, int id, int pos);
    return {3'(ep), 13'(id), 4'(pos), 12'(id * 7 + pos * 13 + ep)};
  endfunction

  always @(posedge clk) begin
    for (int ep = 0; ep < 8; ep++) begin
      if (!rst_n) begin
        s_ep_valid[ep] <= 1'b0;
        src_pos[ep] = 0;
        src_timer[ep] = 0;
        src_queued[ep] = 0;
      end else begin
        // frames arrive at the frame rate, a port FIFO holds four
        if (src_on[ep]) begin
          src_timer[ep]++;
          if (src_timer[ep] >= src_period[ep]) begin
            src_timer[ep] = 0;
            if (src_queued[ep] < 4) src_queued[ep]++;
            else src_port_drops[ep]++;
          end
        end
        if (s_ep_valid[ep] && s_ep_ready[ep]) begin
          if (s_ep_last[ep]) begin
            src_queued[ep]--;
            src_next_id[ep]++;
            src_pos[ep] = 0;
          end else begin
            src_pos[ep]++;
            if (src_cut_at[ep] == src_pos[ep] - 1) begin
              src_cut_at[ep] = -1;
              src_lose_frame(ep);
            end else if (src_starve_at[ep] == src_pos[ep] - 1) begin
              src_starve_at[ep] = -1;
              src_quiet[ep] = 20;
            end
          end
        end else if (src_withdraw_chan[ep] >= 0 && s_ep_valid[ep] && src_pos[ep] == 0 &&
                     (src_withdraw_behind[ep] ? job_waits_behind(src_withdraw_chan[ep]) :
                                                job_waits_fill(src_withdraw_chan[ep]))) begin
          src_withdraw_chan[ep] = -1;
          src_lose_frame(ep);
          src_quiet[ep] = src_withdraw_quiet[ep];
          if (src_withdraw_behind[ep]) dmem_hold = 100;
        end
        if (src_quiet[ep] > 0) begin
          src_quiet[ep]--;
          s_ep_valid[ep] <= 1'b0;
        end else if (src_queued[ep] > 0) begin
          automatic logic [31:0] w = sample_word(ep, src_next_id[ep], src_pos[ep]);
          s_ep_valid[ep] <= 1'b1;
          s_ep_data[ep*32+:32] <= w;
          s_ep_par[ep] <= ^w;
          s_ep_last[ep] <= (src_pos[ep] == src_width[ep] - 1);
        end else begin
          s_ep_valid[ep] <= 1'b0;
        end
      end
    end
  end

  int snk_width[8];
  int snk_last_id[8];
  bit snk_stall[8];
  bit snk_resync[8];
  bit snk_closed[8];
  int snk_gaps[8];
  int snk_closed_offers = 0;
  bit snk_offer_closed[8];
  int snk_silent[8];
  int tx_refill_id[8];
  int snk_period[8];
  bit snk_on[8];
  int snk_timer[8];
  int snk_fill[8];
  logic [31:0] snk_frame[8][16];
  int snk_pos[8];
  typedef logic [31:0] frame_t[16];
  frame_t snk_frames[8][$];

  // frames arrive whole and in order, or as silence
  task automatic sink_check(int ep, frame_t f);
    bit zero = 1'b1;
    int id;
    for (int p = 0; p < snk_width[ep]; p++) if (f[p] != 0) zero = 1'b0;
    if (zero) begin
      snk_silent[ep]++;
      return;
    end
    id = int'(f[0][28:16]);
    for (int p = 0; p < snk_width[ep]; p++)
      if (f[p] !== sample_word(ep, id, p)) begin errors++; $error("sink %0d frame %0d sample %0d: 0x%08h", ep, id, p, f[p]); end
    if (snk_resync[ep]) begin
      if (id <= snk_last_id[ep] && snk_last_id[ep] >= 0) begin errors++; $error("sink %0d: frame %0d repeated or out of order", ep, id); end
    end else if (id != snk_last_id[ep] + 1) begin errors++; $error("sink %0d: frame %0d after frame %0d", ep, id, snk_last_id[ep]); end
    if (snk_last_id[ep] >= 0 && id > snk_last_id[ep] + 1) snk_gaps[ep] += id - snk_last_id[ep] - 1;
    snk_last_id[ep] = id;
  endtask

  always @(posedge clk) begin
    for (int ep = 0; ep < 8; ep++) begin
      if (!rst_n) begin
        m_ep_ready[ep] <= 1'b0;
        m_ep_closed[ep] <= 1'b0;
        snk_fill[ep] = 0;
        snk_pos[ep] = 0;
        snk_timer[ep] = 0;
      end else begin
        if (snk_on[ep]) begin
          snk_timer[ep]++;
          if (snk_timer[ep] >= snk_period[ep]) begin
            snk_timer[ep] = 0;
            if (snk_fill[ep] > 0) snk_fill[ep]--;
          end
        end
        if (m_ep_valid[ep] && m_ep_ready[ep]) begin
          if (^{m_ep_par[ep], m_ep_data[ep*32+:32]} !== 1'b0) begin errors++; $error("sink %0d: sample parity", ep); end
          snk_frame[ep][snk_pos[ep]] = m_ep_data[ep*32+:32];
          if (m_ep_last[ep]) begin
            frame_t f;
            if (snk_pos[ep] != snk_width[ep] - 1) begin errors++; $error("sink %0d: frame of %0d samples", ep, snk_pos[ep] + 1); end
            for (int i = 0; i < 16; i++) f[i] = snk_frame[ep][i];
            snk_frames[ep].push_back(f);
            sink_check(ep, f);
            snk_fill[ep]++;
            snk_pos[ep] = 0;
          end else begin
            snk_pos[ep]++;
          end
        end
        // a closed sink forgets the frame it was taking, and the DMA must
        // withdraw its offer at once
        if (m_ep_closed[ep]) begin
          snk_pos[ep] = 0;
          if (m_ep_valid[ep] && snk_offer_closed[ep]) snk_closed_offers++;
        end
        snk_offer_closed[ep] = m_ep_valid[ep] && m_ep_closed[ep];
        m_ep_closed[ep] <= snk_closed[ep];
        m_ep_ready[ep] <= (snk_fill[ep] < 4) && (rnd(0, 3) != 0) && !snk_stall[ep] && !snk_closed[ep];
      end
    end
  end

  // ===========================================================================
  // Software side: rings of descriptors in DMEM
  // ===========================================================================
  function automatic logic [31:0] dmem_word32(int byte_addr);
    logic [63:0] w = dmem[(byte_addr / 8) % DMEM_WORDS];
    return byte_addr[2] ? w[63:32] : w[31:0];
  endfunction

  task automatic dmem_put32(int byte_addr, logic [31:0] value);
    int word = (byte_addr / 8) % DMEM_WORDS;
    if (byte_addr[2]) dmem[word][63:32] = value;
    else dmem[word][31:0] = value;
  endtask

  function automatic logic [31:0] axi_word32(int byte_addr);
    logic [127:0] w = axi_mem[(byte_addr / 16) % AXI_WORDS];
    return w[(byte_addr % 16)*8+:32];
  endfunction

  task automatic axi_put32(int byte_addr, logic [31:0] value);
    axi_mem[(byte_addr / 16) % AXI_WORDS][(byte_addr % 16)*8+:32] = value;
  endtask

  task automatic put_desc(int addr, int buf_addr, int frames, int width, bit wrap, bit own,
                          int addr2 = 0, bit irq_flag = 1'b1);
    logic [31:0] w1 = '0;
    w1[`RDN_DMA_DESC_LEN]   = 16'(frames);
    w1[`RDN_DMA_DESC_WIDTH] = 4'(width - 1);
    w1[`RDN_DMA_DESC_WRAP]  = wrap;
    w1[`RDN_DMA_DESC_IRQ]   = irq_flag;
    w1[`RDN_DMA_DESC_OWN]   = own;
    dmem_put32(addr, buf_addr);
    dmem_put32(addr + 8, addr2);
    dmem_put32(addr + 12, 32'd0);
    dmem_put32(addr + 4, w1);
  endtask

  function automatic logic [31:0] ctrl_word(int kind, int ep, bit buf_axi, int width, bit src_axi = 1'b0);
    logic [31:0] w = '0;
    w[`RDN_DMA_CTRL_ENABLE]  = 1'b1;
    w[`RDN_DMA_CTRL_KIND]    = 2'(kind);
    w[`RDN_DMA_CTRL_EP]      = 3'(ep);
    w[`RDN_DMA_CTRL_BUF_AXI] = buf_axi;
    w[`RDN_DMA_CTRL_WIDTH]   = 4'(width - 1);
    w[`RDN_DMA_CTRL_SRC_AXI] = src_axi;
    return w;
  endfunction

  // ===========================================================================
  // Error and interrupt monitor
  // ===========================================================================
  int err_events[256];
  int irq_events[16];
  longint irq_last[16];
  longint axi_err_at = -1;

  int ep_refused_chan[$];
  bit ep_refused_uncorr = 1'b0;

  // every data error found by the mover and every AXI error of a channel not
  // in reset must reach the error output, in a later cycle if they meet
  int found_data = 0;
  int found_axi = 0;
  int errors_met = 0;
  int err_log_synd[$];
  int err_log_addr[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_mover.data_err_event) found_data++;
      if (dut.u_errq.axi_err_logged) found_axi++;
      if (dut.u_mover.data_err_event && dut.u_errq.axi_err_logged) errors_met++;
      if (err_valid) begin
        err_log_synd.push_back(int'(err_synd));
        err_log_addr.push_back(int'(err_addr));
      end
    end
  end

  always @(posedge clk) begin
    if (err_valid) err_events[err_synd]++;
    if (err_valid && err_synd == `RDN_DMA_SYND_EP) begin
      ep_refused_chan.push_back(int'(err_addr));
      if (err_uncorr) ep_refused_uncorr = 1'b1;
    end
    for (int c = 0; c < 16; c++)
      if (irq[c]) begin
        irq_events[c]++;
        irq_last[c] = cycles;
      end
    if (rst_n && axi_err_at < 0 && ((dma_b_valid && dma_b_ready && dma_b_resp != `RDN_AXI_RESP_OKAY) ||
                                    (dma_r_valid && dma_r_ready && dma_r_resp != `RDN_AXI_RESP_OKAY)))
      axi_err_at = cycles;
  end

  int ring_slot[16];

  // ===========================================================================
  // Stream channel checkers
  // ===========================================================================
  // RX: the frames of each completed descriptor follow the previous one,
  // after exactly the number of frames its status reports as dropped.
  task automatic rx_ring_check(int ch, int ep, int ring, int bufs[2], int frames, int width,
                               bit on_axi, int count, int hold_cycles, ref int next_id,
                               output int dropped);
    int slot;
    slot = ring_slot[ch];
    dropped = 0;
    repeat (count) begin
      int desc = ring + slot * 16;
      logic [31:0] status;
      automatic int waited = 0;
      while (dmem_word32(desc + 4) & 32'h8000_0000) begin
        @(posedge clk);
        waited++;
        if (waited > 400000) begin errors++; $error("channel %0d: descriptor %0d never completed", ch, slot); return; end
      end
      status = dmem_word32(desc + 12);
      if (!status[`RDN_DMA_DSTAT_DONE] || status[`RDN_DMA_DSTAT_AXI_ERR] || status[`RDN_DMA_DSTAT_DATA_ERR])
        begin errors++; $error("channel %0d: descriptor status 0x%08h", ch, status); end
      next_id += int'(status[`RDN_DMA_DSTAT_SUBST]);
      dropped += int'(status[`RDN_DMA_DSTAT_SUBST]);
      for (int f = 0; f < frames; f++) begin
        for (int p = 0; p < width; p++) begin
          int a = bufs[slot] + (f * width + p) * 4;
          logic [31:0] got = on_axi ? axi_word32(a) : dmem_word32(a);
          logic [31:0] expected = sample_word(ep, next_id, p);
          if (got !== expected) begin errors++; $error("channel %0d buffer %0d frame %0d sample %0d: 0x%08h, expected 0x%08h", ch, slot, f, p, got, expected); end
        end
        next_id++;
      end
      repeat (hold_cycles) @(posedge clk);
      put_desc(desc, bufs[slot], frames, width, slot == 1, 1'b1);
      slot = 1 - slot;
      ring_slot[ch] = slot;
    end
  endtask

  // RX with cut frames: every frame of the ring is whole or all zeros, a
  // zero frame stands for a frame that the source cut, a cut frame may also
  // be missing when its job took the next frame, and the descriptor counts
  // exactly its zero and missing frames in SUBST.
  int ring_skipped = 0;

  function automatic bit was_cut_id(int ep, int id);
    foreach (src_cut_ids[ep][i]) if (src_cut_ids[ep][i] == id) return 1'b1;
    return 1'b0;
  endfunction

  task automatic rx_cut_check(int ch, int ep, int ring, int bufs[2], int frames, int width,
                              int count, ref int next_id, output int zero_frames);
    int slot;
    slot = ring_slot[ch];
    zero_frames = 0;
    repeat (count) begin
      int desc = ring + slot * 16;
      int desc_zero;
      logic [31:0] status;
      automatic int waited = 0;
      while (dmem_word32(desc + 4) & 32'h8000_0000) begin
        @(posedge clk);
        waited++;
        if (waited > 100000) begin errors++; $error("channel %0d: descriptor %0d never completed", ch, slot); return; end
      end
      status = dmem_word32(desc + 12);
      if (!status[`RDN_DMA_DSTAT_DONE] || status[`RDN_DMA_DSTAT_AXI_ERR] || status[`RDN_DMA_DSTAT_DATA_ERR])
        begin errors++; $error("channel %0d: descriptor status 0x%08h", ch, status); end
      desc_zero = 0;
      for (int f = 0; f < frames; f++) begin
        bit zero = 1'b1;
        for (int p = 0; p < width; p++) begin
          int a = bufs[slot] + (f * width + p) * 4;
          if (dmem_word32(a) != 0) zero = 1'b0;
        end
        while (!zero && was_cut_id(ep, next_id) &&
               dmem_word32(bufs[slot] + f * width * 4) == sample_word(ep, next_id + 1, 0)) begin
          next_id++;
          desc_zero++;
          ring_skipped++;
        end
        if (zero) begin
          automatic bit was_cut = 1'b0;
          foreach (src_cut_ids[ep][i]) if (src_cut_ids[ep][i] == next_id) was_cut = 1'b1;
          if (!was_cut) begin errors++; $error("channel %0d: zero frame in place of frame %0d, which was not cut", ch, next_id); end
          desc_zero++;
        end else begin
          for (int p = 0; p < width; p++) begin
            int a = bufs[slot] + (f * width + p) * 4;
            logic [31:0] got = dmem_word32(a);
            logic [31:0] expected = sample_word(ep, next_id, p);
            if (got !== expected) begin errors++; $error("channel %0d buffer %0d frame %0d sample %0d: 0x%08h, expected 0x%08h", ch, slot, f, p, got, expected); end
          end
        end
        next_id++;
      end
      if (int'(status[`RDN_DMA_DSTAT_SUBST]) != desc_zero || status[`RDN_DMA_DSTAT_SLIP] != (desc_zero != 0))
        begin errors++; $error("channel %0d: %0d cut frames, descriptor status 0x%08h", ch, desc_zero, status); end
      zero_frames += desc_zero;
      put_desc(desc, bufs[slot], frames, width, slot == 1, 1'b1);
      slot = 1 - slot;
      ring_slot[ch] = slot;
    end
  endtask

  // TX: the sink sees the buffer frames in ring order, with silent frames
  // only where descriptor status reports substitution.
  task automatic tx_fill(int ep, int buf_addr, int frames, int width, bit on_axi, int base_id);
    for (int f = 0; f < frames; f++)
      for (int p = 0; p < width; p++) begin
        logic [31:0] w = sample_word(ep, base_id + f, p);
        if (on_axi) axi_put32(buf_addr + (f * width + p) * 4, w);
        else dmem_put32(buf_addr + (f * width + p) * 4, w);
      end
  endtask

  task automatic tx_ring_run(int ch, int ep, int ring, int bufs[2], int frames, int width,
                             bit on_axi, int count, int hold_cycles, output int silent_reported);
    int slot;
    slot = ring_slot[ch];
    silent_reported = 0;
    repeat (count) begin
      int desc = ring + slot * 16;
      logic [31:0] status;
      automatic int waited = 0;
      while (dmem_word32(desc + 4) & 32'h8000_0000) begin
        @(posedge clk);
        waited++;
        if (waited > 400000) begin errors++; $error("channel %0d: descriptor %0d never completed", ch, slot); return; end
      end
      status = dmem_word32(desc + 12);
      if (!status[`RDN_DMA_DSTAT_DONE]) begin errors++; $error("channel %0d: descriptor status 0x%08h", ch, status); end
      silent_reported += int'(status[`RDN_DMA_DSTAT_SUBST]);
      repeat (hold_cycles) @(posedge clk);
      tx_fill(ep, bufs[slot], frames, width, on_axi, tx_refill_id[ep]);
      tx_refill_id[ep] += frames;
      put_desc(desc, bufs[slot], frames, width, slot == 1, 1'b1);
      slot = 1 - slot;
      ring_slot[ch] = slot;
    end
  endtask

  // ===========================================================================
  // Rings of one descriptor
  // ===========================================================================
  // Once OWN reads clear, the channel touches neither the buffer nor the
  // descriptor until software sets OWN again.
  localparam int RING_ONE_PERIOD = 200;
  longint aw_last = -1;

  always @(posedge clk) if (rst_n && dma_aw_valid && dma_aw_ready) aw_last = cycles;

  task automatic wait_own_clear(int ch, int desc, output longint at);
    automatic int waited = 0;
    while ((dmem_word32(desc + 4) & 32'h8000_0000) && waited < 100000) begin
      @(posedge clk);
      waited++;
    end
    at = cycles;
    if (waited >= 100000) begin errors++; $error("channel %0d: descriptor at 0x%05h never completed", ch, desc); end
  endtask

  function automatic int dmem_writes_since(int byte_addr, int bytes, longint since);
    int count = 0;
    foreach (dmem_writes[w])
      if (w >= byte_addr / 8 && w < (byte_addr + bytes + 7) / 8 && longint'(dmem_writes[w]) > since) count++;
    return count;
  endfunction

  task automatic channel_reset(int ch);
    logic [31:0] value;
    ch_write(ch, `RDN_DMA_CH_CTRL, 32'h2);
    do ch_read(ch, `RDN_DMA_CH_CTRL, value); while (value[`RDN_DMA_CTRL_RESET]);
  endtask

  task automatic check_quiet(int ch, int desc, longint since, int frames);
    logic [31:0] value;
    if (dmem_writes_since(desc, 16, since) != 0)
      begin errors++; $error("channel %0d: descriptor written again after OWN read clear", ch); end
    ch_read(ch, `RDN_DMA_CH_FRAMES, value);
    if (value != frames) begin errors++; $error("channel %0d: CH_FRAMES %0d, expected %0d", ch, value, frames); end
  endtask

  // RX: every frame after the completion is an overrun, and the frames
  // after OWN is set again follow the dropped ones in order.
  task automatic ring_one_rx(int ch, int ep, int desc, int buf_addr, int frames, int width);
    logic [31:0] status, value;
    longint cleared, resumed;
    int first_id, next_id, irq_mark, words;
    words = frames * width;
    src_width[ep] = width;
    src_period[ep] = RING_ONE_PERIOD;
    put_desc(desc, buf_addr, frames, width, 1'b1, 1'b1);
    ch_write(ch, `RDN_DMA_CH_RING, desc);
    ch_write(ch, `RDN_DMA_CH_CTRL, ctrl_word(`RDN_DMA_KIND_RX, ep, 1'b0, width));
    src_on[ep] = 1'b1;

    wait_own_clear(ch, desc, cleared);
    irq_mark = irq_events[ch];
    status = dmem_word32(desc + 12);
    if (!status[`RDN_DMA_DSTAT_DONE] || status[`RDN_DMA_DSTAT_SLIP])
      begin errors++; $error("RX ring of one, LEN %0d: status 0x%08h", frames, status); end
    value = dmem_word32(buf_addr);
    first_id = int'(value[28:16]);
    for (int i = 0; i < words; i++) begin
      if (dmem_word32(buf_addr + i * 4) !== sample_word(ep, first_id + i / width, i % width))
        begin errors++; $error("RX ring of one, LEN %0d: word %0d 0x%08h", frames, i, dmem_word32(buf_addr + i * 4)); end
      dmem_put32(buf_addr + i * 4, 32'h50F7_0000 + i);
    end

    repeat (8 * RING_ONE_PERIOD) @(posedge clk);
    if (dmem_writes_since(buf_addr, words * 4, cleared) != 0)
      begin errors++; $error("RX ring of one, LEN %0d: %0d buffer words written after OWN read clear", frames,
                             dmem_writes_since(buf_addr, words * 4, cleared)); end
    for (int i = 0; i < words; i++)
      if (dmem_word32(buf_addr + i * 4) !== 32'h50F7_0000 + i)
        begin errors++; $error("RX ring of one, LEN %0d: software word %0d overwritten", frames, i); end
    check_quiet(ch, desc, cleared, frames);
    ch_read(ch, `RDN_DMA_CH_SUBST, value);
    if (value < 6) begin errors++; $error("RX ring of one, LEN %0d: %0d overruns in eight frames", frames, value); end
    ch_read(ch, `RDN_DMA_CH_STATUS, value);
    if (!value[`RDN_DMA_ST_SLIP]) begin errors++; $error("RX ring of one, LEN %0d: CH_STATUS 0x%08h", frames, value); end

    // OWN set again: the channel resumes behind the dropped frames
    put_desc(desc, buf_addr, frames, width, 1'b1, 1'b1);
    wait_own_clear(ch, desc, resumed);
    src_on[ep] = 1'b0;
    status = dmem_word32(desc + 12);
    next_id = first_id + frames + int'(status[`RDN_DMA_DSTAT_SUBST]);
    if (!status[`RDN_DMA_DSTAT_DONE] || !status[`RDN_DMA_DSTAT_SLIP] || status[`RDN_DMA_DSTAT_SUBST] < 6)
      begin errors++; $error("RX ring of one, LEN %0d: status 0x%08h after the overruns", frames, status); end
    for (int i = 0; i < words; i++)
      if (dmem_word32(buf_addr + i * 4) !== sample_word(ep, next_id + i / width, i % width))
        begin errors++; $error("RX ring of one, LEN %0d: resumed word %0d 0x%08h, expected 0x%08h", frames, i,
                               dmem_word32(buf_addr + i * 4), sample_word(ep, next_id + i / width, i % width)); end
    if (irq_events[ch] - irq_mark != int'(status[`RDN_DMA_DSTAT_SUBST]) + 1)
      begin errors++; $error("RX ring of one, LEN %0d: %0d interrupts for %0d overruns and one completion", frames,
                             irq_events[ch] - irq_mark, status[`RDN_DMA_DSTAT_SUBST]); end
    check_quiet(ch, desc, resumed, 2 * frames);
    repeat (4 * RING_ONE_PERIOD) @(posedge clk);
    channel_reset(ch);
    $display("%0t RX ring of one, LEN %0d: %0d overruns, then resumed", $time, frames, status[`RDN_DMA_DSTAT_SUBST]);
  endtask

  // TX: every frame after the completion is silence, and the refilled
  // buffer goes out once when OWN is set again.
  task automatic ring_one_tx(int ch, int ep, int desc, int buf_addr, int frames, int width);
    logic [31:0] status, value;
    longint cleared, resumed;
    int start, mark, silent, sent, irq_mark;
    snk_width[ep] = width;
    snk_period[ep] = RING_ONE_PERIOD;
    tx_fill(ep, buf_addr, frames, width, 1'b0, tx_refill_id[ep]);
    tx_refill_id[ep] += frames;
    put_desc(desc, buf_addr, frames, width, 1'b1, 1'b1);
    start = snk_frames[ep].size();
    ch_write(ch, `RDN_DMA_CH_RING, desc);
    ch_write(ch, `RDN_DMA_CH_CTRL, ctrl_word(`RDN_DMA_KIND_TX, ep, 1'b0, width));
    snk_on[ep] = 1'b1;

    wait_own_clear(ch, desc, cleared);
    irq_mark = irq_events[ch];
    mark = snk_frames[ep].size();
    if (mark - start != frames) begin errors++; $error("TX ring of one, LEN %0d: %0d frames before OWN read clear", frames, mark - start); end
    tx_fill(ep, buf_addr, frames, width, 1'b0, tx_refill_id[ep]);
    tx_refill_id[ep] += frames;

    repeat (8 * RING_ONE_PERIOD) @(posedge clk);
    silent = 0;
    sent = 0;
    for (int i = mark; i < snk_frames[ep].size(); i++)
      if (snk_frames[ep][i][0] == 0) silent++;
      else sent++;
    if (sent != 0 || silent < 6)
      begin errors++; $error("TX ring of one, LEN %0d: %0d buffer and %0d silent frames after OWN read clear", frames, sent, silent); end
    check_quiet(ch, desc, cleared, frames);
    ch_read(ch, `RDN_DMA_CH_SUBST, value);
    if (value < 6) begin errors++; $error("TX ring of one, LEN %0d: %0d underruns in eight frames", frames, value); end
    ch_read(ch, `RDN_DMA_CH_STATUS, value);
    if (!value[`RDN_DMA_ST_SLIP]) begin errors++; $error("TX ring of one, LEN %0d: CH_STATUS 0x%08h", frames, value); end

    // OWN set again: the refilled frames follow the silence once
    put_desc(desc, buf_addr, frames, width, 1'b1, 1'b1);
    wait_own_clear(ch, desc, resumed);
    snk_on[ep] = 1'b0;
    status = dmem_word32(desc + 12);
    silent = 0;
    sent = 0;
    for (int i = mark; i < snk_frames[ep].size(); i++)
      if (snk_frames[ep][i][0] != 0) sent++;
      else if (sent == 0) silent++;
    if (sent != frames) begin errors++; $error("TX ring of one, LEN %0d: %0d frames sent for one descriptor", frames, sent); end
    if (!status[`RDN_DMA_DSTAT_DONE] || !status[`RDN_DMA_DSTAT_SLIP] || int'(status[`RDN_DMA_DSTAT_SUBST]) != silent)
      begin errors++; $error("TX ring of one, LEN %0d: %0d silent frames, status 0x%08h", frames, silent, status); end
    if (irq_events[ch] - irq_mark != silent + 1)
      begin errors++; $error("TX ring of one, LEN %0d: %0d interrupts for %0d underruns and one completion", frames,
                             irq_events[ch] - irq_mark, silent); end
    check_quiet(ch, desc, resumed, 2 * frames);
    channel_reset(ch);
    $display("%0t TX ring of one, LEN %0d: %0d underruns, then resumed", $time, frames, silent);
  endtask

  // COPY: the descriptor is copied once, a source refilled as soon as OWN
  // reads clear stays put, and a new ENABLE copies the refill.
  task automatic ring_one_copy(int ch, int desc, int src, int dst, int frames, int width, bit src_axi);
    logic [31:0] status, value;
    longint cleared;
    int irq_mark, words;
    words = frames * width;
    for (int i = 0; i < words; i++)
      if (src_axi) begin
        axi_put32(src + i * 4, 32'hC1A0_0000 + i);
        dmem_put32(dst + i * 4, 32'd0);
      end else begin
        dmem_put32(src + i * 4, 32'hC1A0_0000 + i);
        axi_put32(dst + i * 4, 32'd0);
      end
    put_desc(desc, src, frames, width, 1'b1, 1'b1, dst);
    irq_mark = irq_events[ch];
    ch_write(ch, `RDN_DMA_CH_RING, desc);
    ch_write(ch, `RDN_DMA_CH_CTRL, ctrl_word(`RDN_DMA_KIND_M2M, 0, 1'b0, width, src_axi));

    wait_own_clear(ch, desc, cleared);
    for (int i = 0; i < words; i++)
      if (src_axi) axi_put32(src + i * 4, 32'hC1B0_0000 + i);
      else dmem_put32(src + i * 4, 32'hC1B0_0000 + i);

    repeat (3000) @(posedge clk);
    for (int i = 0; i < words; i++) begin
      automatic logic [31:0] got = src_axi ? dmem_word32(dst + i * 4) : axi_word32(dst + i * 4);
      if (got !== 32'hC1A0_0000 + i) begin errors++; $error("copy ring of one, LEN %0d: word %0d 0x%08h", frames, i, got); end
    end
    if (src_axi ? (dmem_writes_since(dst, words * 4, cleared) != 0) : (aw_last > cleared))
      begin errors++; $error("copy ring of one, LEN %0d: destination written after OWN read clear", frames); end
    check_quiet(ch, desc, cleared, frames);
    ch_read(ch, `RDN_DMA_CH_STATUS, value);
    if (value[`RDN_DMA_ST_ACTIVE] || !value[`RDN_DMA_ST_STARVED])
      begin errors++; $error("copy ring of one, LEN %0d: CH_STATUS 0x%08h", frames, value); end
    if (irq_events[ch] - irq_mark != 1)
      begin errors++; $error("copy ring of one, LEN %0d: %0d completion interrupts", frames, irq_events[ch] - irq_mark); end

    // OWN and a new ENABLE: the refilled source is copied once
    put_desc(desc, src, frames, width, 1'b1, 1'b1, dst);
    ch_write(ch, `RDN_DMA_CH_CTRL, ctrl_word(`RDN_DMA_KIND_M2M, 0, 1'b0, width, src_axi) & ~32'h1);
    ch_write(ch, `RDN_DMA_CH_CTRL, ctrl_word(`RDN_DMA_KIND_M2M, 0, 1'b0, width, src_axi));
    wait_own_clear(ch, desc, cleared);
    repeat (3000) @(posedge clk);
    status = dmem_word32(desc + 12);
    if (!status[`RDN_DMA_DSTAT_DONE] || status[`RDN_DMA_DSTAT_SLIP])
      begin errors++; $error("copy ring of one, LEN %0d: status 0x%08h", frames, status); end
    for (int i = 0; i < words; i++) begin
      automatic logic [31:0] got = src_axi ? dmem_word32(dst + i * 4) : axi_word32(dst + i * 4);
      if (got !== 32'hC1B0_0000 + i) begin errors++; $error("copy ring of one, LEN %0d: refilled word %0d 0x%08h", frames, i, got); end
    end
    check_quiet(ch, desc, cleared, 2 * frames);
    channel_reset(ch);
    $display("%0t copy ring of one, LEN %0d: copied once for each OWN", $time, frames);
  endtask

  // ===========================================================================
  // ENABLE cleared and set again while the channel holds a descriptor
  // ===========================================================================
  // ENABLE is cleared with the channel caught on a ring of three at
  // RESTART_RING in one of the states below. For a read, write-back or job
  // under way, ENABLE is set and cleared again on the old ring first. Once
  // BUSY reads 0, software rebuilds the ring and sets ENABLE. Buffers are in
  // DMEM (copy destinations too, with the copy sources in system memory),
  // and every DMEM write to them is counted.
  localparam int RESTART_HELD = 0;  // descriptor and its prefetched successor held
  localparam int RESTART_READ = 1;  // prefetch read under way at the rise
  localparam int RESTART_WB = 2;  // write-back pending or under way at the rise
  localparam int RESTART_JOB = 3;  // job of the held descriptor in flight at the rise
  localparam int RESTART_PORT = 4;  // write-back held in the DMEM port with ENABLE clear
  localparam int RESTART_FRAME = 5;  // last frame write of a retired job held in the DMEM port
  localparam int RESTART_BUF = 32'h5800;
  localparam int RESTART_SRC = 32'hE000;
  localparam int RESTART_PERIOD = 150;
  int restart_kinds[3] = '{`RDN_DMA_KIND_RX, `RDN_DMA_KIND_TX, `RDN_DMA_KIND_M2M};
  int restart_tx_base[3];

  // every write-back of word 1 carries the word that software last wrote there
  logic [31:0] desc_w1[int];
  int win_lo = -1;
  int win_hi = -1;
  int win_count[int];
  int win_words = 0;
  bit quiet_on = 1'b0;

  always @(posedge clk) begin
    if (rst_n && dma_req_valid && dma_req_ready && dma_req_write) begin
      for (int half = 0; half < 2; half++) begin
        automatic int ba = int'(dma_req_addr) * 8 + half * 4;
        automatic logic [31:0] data = dma_req_wdata[half*32+:32];
        if (dma_req_mask[half*4+:4] != 4'h0) begin
          if (ba % 16 == 4 && desc_w1.exists(ba - 4) && data !== (desc_w1[ba-4] & 32'h7FFF_FFFF))
            begin errors++; $error("descriptor 0x%05h written back with word 1 0x%08h, its own is 0x%08h", ba - 4, data, desc_w1[ba-4]); end
          if (quiet_on && ((ba >= RESTART_RING && ba < RESTART_RING + 48) ||
                           (ba >= RESTART_BUF && ba < RESTART_BUF + 3 * 32'h100)))
            begin errors++; $error("DMEM write to 0x%05h after BUSY read 0 with ENABLE clear", ba); end
          if (ba >= win_lo && ba < win_hi) begin
            if (win_count.exists(ba)) win_count[ba]++;
            else win_count[ba] = 1;
            win_words++;
          end
        end
      end
    end
  end

  function automatic int restart_buf(int d);
    return RESTART_BUF + 32'h100 * d;
  endfunction

  function automatic logic [31:0] restart_marker(int d, int i);
    return 32'h3A4B_0000 + d * 256 + i;
  endfunction

  function automatic logic [31:0] copy_word(int epoch, int d, int i);
    return {8'hC5, 4'(epoch), 4'(d), 16'(i)};
  endfunction

  // buffers and descriptors of the ring
  task automatic restart_build(int kind, int ep, int width, int lens[3], int epoch);
    for (int d = 0; d < 3; d++) begin
      automatic logic [31:0] w1 = '0;
      for (int i = 0; i < 64; i++) dmem_put32(restart_buf(d) + i * 4, restart_marker(d, i));
      if (kind == `RDN_DMA_KIND_TX) begin
        restart_tx_base[d] = tx_refill_id[ep];
        tx_fill(ep, restart_buf(d), lens[d], width, 1'b0, tx_refill_id[ep]);
        tx_refill_id[ep] += lens[d];
      end
      if (kind == `RDN_DMA_KIND_M2M) begin
        for (int i = 0; i < 64; i++) axi_put32(RESTART_SRC + 32'h100 * d + i * 4, copy_word(epoch, d, i));
        put_desc(RESTART_RING + 16 * d, RESTART_SRC + 32'h100 * d, lens[d], width, d == 2, 1'b1,
                 restart_buf(d), d == 1);
      end else begin
        put_desc(RESTART_RING + 16 * d, restart_buf(d), lens[d], width, d == 2, 1'b1, 0, d == 1);
      end
      w1[`RDN_DMA_DESC_LEN]   = 16'(lens[d]);
      w1[`RDN_DMA_DESC_WIDTH] = 4'(width - 1);
      w1[`RDN_DMA_DESC_WRAP]  = (d == 2);
      w1[`RDN_DMA_DESC_IRQ]   = (d == 1);
      w1[`RDN_DMA_DESC_OWN]   = 1'b1;
      desc_w1[RESTART_RING+16*d] = w1;
    end
  endtask

  task automatic restart_stall_wait(string name, string what);
    automatic int waited = 0;
    while (stall_chan >= 0 && waited < 40000) begin
      @(posedge clk);
      waited++;
    end
    if (stall_chan >= 0) begin
      errors++;
      $error("%s: %s never seen", name, what);
      stall_chan = -1;
      dmem_ready_pct = 0;
    end
  endtask

  // frames of buffer d that the channel wrote since the watch began, which
  // must be a prefix of whole frames of the descriptor, each word written once
  function automatic int restart_written(int d, int width, int len, string name);
    int words = 0;
    bit bad = 1'b0;
    for (int i = 0; i < 64; i++) begin
      automatic int a = restart_buf(d) + i * 4;
      automatic int n = win_count.exists(a) ? win_count[a] : 0;
      if (!bad && (n > 1 || (n == 1 && i != words) || (n == 1 && i >= len * width))) begin
        errors++;
        bad = 1'b1;
        $error("%s: buffer %0d word %0d written %0d times after the rise, behind %0d words", name, d, i, n, words);
      end
      if (n == 1 && !bad) words++;
    end
    if (words % width != 0) begin errors++; $error("%s: buffer %0d holds %0d words of frames of %0d", name, d, words, width); end
    return words / width;
  endfunction

  // BUSY is read until it clears, and from then on until ENABLE is set
  // again no DMEM write may reach the ring or its buffers
  task automatic wait_busy_clear(int ch, string name);
    logic [31:0] value;
    int reads = 0;
    do begin
      ch_read(ch, `RDN_DMA_CH_STATUS, value);
      reads++;
    end while (value[`RDN_DMA_ST_BUSY] && reads < 20000);
    if (value[`RDN_DMA_ST_BUSY]) begin errors++; $error("%s: BUSY never read 0 with ENABLE clear", name); end
    quiet_on = 1'b1;
  endtask

  // a descriptor 1 that completed with ENABLE clear, with its own frames
  task automatic restart_check_completed(int kind, int ep, int width, int len, string name);
    logic [31:0] status, first;
    status = dmem_word32(RESTART_RING + 28);
    if ((dmem_word32(RESTART_RING + 20) & 32'h8000_0000) || !status[`RDN_DMA_DSTAT_DONE])
      begin errors++; $error("%s: descriptor 1, completed with ENABLE clear, reads word 1 0x%08h and status 0x%08h",
                             name, dmem_word32(RESTART_RING + 20), status); end
    if (kind == `RDN_DMA_KIND_TX) return;
    first = dmem_word32(restart_buf(1));
    for (int i = 0; i < len * width; i++) begin
      automatic logic [31:0] got = dmem_word32(restart_buf(1) + i * 4);
      automatic logic [31:0] expected = (kind == `RDN_DMA_KIND_RX) ?
          sample_word(ep, int'(first[28:16]) + i / width, i % width) : copy_word(0, 1, i);
      if (got !== expected)
        begin errors++; $error("%s: descriptor 1 written back with ENABLE clear, word %0d 0x%08h, expected 0x%08h",
                               name, i, got, expected); end
    end
  endtask

  task automatic restart_case(int kind, int mode, int n);
    int ch, ep, width, k, rx_id, sink_mark, frames_mark, subst_mark, moved, engine_state;
    int subst_first = -1;
    int lens[3];
    int filled[3];
    string name, kind_name, mode_name;
    bit caught, job_at_rise;
    logic [31:0] value, status, first, ctrl;
    longint rise_at, done_at;
    lens = '{n, n + 1, n + 2};
    width = 2 + (n + mode) % 3;
    k = 1 + (n + mode) % n;
    ch = (kind == `RDN_DMA_KIND_RX) ? 4 : (kind == `RDN_DMA_KIND_TX) ? 6 : 10;
    ep = (kind == `RDN_DMA_KIND_RX) ? 4 : (kind == `RDN_DMA_KIND_TX) ? 5 : 0;
    ctrl = ctrl_word(kind, ep, 1'b0, width, kind == `RDN_DMA_KIND_M2M);
    case (kind)
      `RDN_DMA_KIND_RX: kind_name = "RX";
      `RDN_DMA_KIND_TX: kind_name = "TX";
      default: kind_name = "copy";
    endcase
    case (mode)
      RESTART_HELD: mode_name = "descriptor held";
      RESTART_READ: mode_name = "read under way";
      RESTART_WB: mode_name = "write-back under way";
      RESTART_JOB: mode_name = "job in flight";
      RESTART_PORT: mode_name = "write-back held in the DMEM port";
      default: mode_name = "frame write held in the DMEM port";
    endcase
    name = $sformatf("%s restart, %s, LEN %0d", kind_name, mode_name, n);
    win_lo = -1;
    win_hi = -1;

    // first pass: descriptor 0 completes and descriptor 1 takes over
    restart_build(kind, ep, width, lens, 0);
    if (kind == `RDN_DMA_KIND_RX) begin
      src_width[ep] = width;
      src_period[ep] = RESTART_PERIOD;
      src_on[ep] = 1'b1;
    end
    if (kind == `RDN_DMA_KIND_TX) begin
      snk_width[ep] = width;
      snk_period[ep] = RESTART_PERIOD;
      snk_resync[ep] = 1'b1;
      snk_on[ep] = 1'b1;
    end
    stall_chan = -1;
    if (mode == RESTART_READ) stall_event = STALL_FETCH;
    else stall_event = STALL_JOB;
    stall_left = (mode == RESTART_WB || mode == RESTART_PORT) ? 0 : lens[1] - k;
    if (mode != RESTART_HELD) stall_chan = ch;
    ch_write(ch, `RDN_DMA_CH_RING, RESTART_RING);
    ch_write(ch, `RDN_DMA_CH_CTRL, ctrl);

    // catch the channel on descriptor 1 and clear ENABLE
    if (mode == RESTART_HELD) begin
      caught = 1'b0;
      for (int waited = 0; waited < 40000 && !caught; waited++) begin
        @(posedge clk);
        caught = dut.cur_valid_reg[ch] && dut.next_valid_reg[ch] &&
                 dut.cur_addr_reg[ch] == 14'((RESTART_RING + 16) >> 4) &&
                 (lens[1] - int'(dut.cur_left_reg[ch])) >= k;
      end
      if (!caught) begin errors++; $error("%s: descriptor 1 never held with %0d frames", name, k); end
      restart_stall(kind, ep, 1'b1);
    end else begin
      restart_stall_wait(name, mode == RESTART_READ ? "fetch of descriptor 2" : "job on descriptor 1");
    end
    ch_write(ch, `RDN_DMA_CH_CTRL, ctrl & ~32'h1);
    if (mode == RESTART_HELD) restart_stall(kind, ep, 1'b0);
    if (mode == RESTART_WB || mode == RESTART_PORT) begin
      stall_event = (mode == RESTART_WB) ? STALL_WB : STALL_PORT;
      stall_chan = ch;
      restart_stall(kind, ep, 1'b0);
      restart_stall_wait(name, "write-back of descriptor 1 with ENABLE clear");
    end

    if (mode == RESTART_FRAME) begin
      stall_event = STALL_FRAME;
      stall_chan = ch;
      restart_stall(kind, ep, 1'b0);
      restart_stall_wait(name, "last DMEM write of the job on descriptor 1");
    end

    // A write of the channel held in the port keeps BUSY set. For the OWN
    // word of descriptor 1 the channel also waits to fetch, but the frame
    // write stays after its job has retired, with the successor prefetched
    // and nothing else of the channel pending.
    if (mode == RESTART_PORT || mode == RESTART_FRAME) begin
      for (int i = 0; i < 8; i++) begin
        repeat (rnd(1, 20)) @(posedge clk);
        ch_read(ch, `RDN_DMA_CH_STATUS, value);
        if (!value[`RDN_DMA_ST_BUSY])
          begin errors++; $error("%s: BUSY reads 0 with a write of the channel held in the DMEM port", name); end
      end
      if (mode == RESTART_PORT && !(dmem_word32(RESTART_RING + 20) & 32'h8000_0000))
        begin errors++; $error("%s: OWN of descriptor 1 cleared while the port was closed", name); end
      if (mode == RESTART_FRAME && (dut.busy_reg[ch] || !dut.next_valid_reg[ch] || dut.need_fetch_reg[ch] ||
                                    dut.need_wb_reg[ch] || dut.u_desc.de_busy))
        begin errors++; $error("%s: more than the held write is pending on the channel", name); end
      restart_stall(kind, ep, 1'b0);
    end

    // ENABLE set in the caught state on the old ring, then cleared again.
    // Nothing may be written into the buffers but the frame of a job of
    // descriptor 1 in flight at the rise, which ends in its old buffer.
    if (mode == RESTART_READ || mode == RESTART_WB || mode == RESTART_JOB) begin
      case (mode)
        RESTART_READ:
        caught = dut.u_desc.de_busy && dut.u_desc.de_chan_reg == 4'(ch) && dut.u_desc.de_state_reg <= 3'd3;
        RESTART_WB:
        caught = dut.need_wb_reg[ch] || (dut.u_desc.de_busy && dut.u_desc.de_chan_reg == 4'(ch) &&
                                          dut.u_desc.de_state_reg >= 3'd4);
        default: caught = dut.busy_reg[ch];
      endcase
      if (!caught) begin errors++; $error("%s: channel left its state before the rise", name); end
      engine_state = int'(dut.u_desc.de_state_reg);
      subst_first = int'(dut.subst_total_reg[ch]);
      job_at_rise = dut.busy_reg[ch] || (dut.job_valid_reg && dut.job_chan_reg == 4'(ch));
      win_count.delete();
      win_words = 0;
      win_lo = RESTART_BUF;
      win_hi = RESTART_BUF + 3 * 32'h100;
      ch_write(ch, `RDN_DMA_CH_CTRL, ctrl);
      restart_stall(kind, ep, 1'b0);
      repeat (3 * RESTART_PERIOD) @(posedge clk);
      ch_write(ch, `RDN_DMA_CH_CTRL, ctrl & ~32'h1);
      wait_busy_clear(ch, name);
      if (kind == `RDN_DMA_KIND_TX || !job_at_rise) begin
        if (win_words != 0)
          begin errors++; $error("%s: %0d buffer words written after the rise on the old ring", name, win_words); end
      end else begin
        if (win_words > width)
          begin errors++; $error("%s: %0d buffer words written after the rise on the old ring", name, win_words); end
        foreach (win_count[a])
          if (a < restart_buf(1) || a >= restart_buf(2))
            begin errors++; $error("%s: word 0x%05h written after the rise on the old ring", name, a); end
      end
      win_lo = -1;
      win_hi = -1;
    end else begin
      engine_state = int'(dut.u_desc.de_state_reg);
      wait_busy_clear(ch, name);
    end
    if (mode == RESTART_WB || mode == RESTART_PORT) restart_check_completed(kind, ep, width, lens[1], name);

    // software rebuilds the ring once BUSY reads 0 and sets ENABLE
    repeat (rnd(1, 2) * RESTART_PERIOD) @(posedge clk);
    restart_build(kind, ep, width, lens, 1);
    if (mode == RESTART_HELD && !(dut.cur_valid_reg[ch] && dut.next_valid_reg[ch]))
      begin errors++; $error("%s: descriptors no longer held at the rise", name); end
    rise_at = cycles;
    win_count.delete();
    win_words = 0;
    win_lo = RESTART_BUF;
    win_hi = RESTART_BUF + 3 * 32'h100;
    sink_mark = snk_frames[ep].size();
    snk_last_id[ep] = -1;
    frames_mark = int'(dut.frames_reg[ch]);
    subst_mark = int'(dut.subst_total_reg[ch]);
    quiet_on = 1'b0;
    ch_write(ch, `RDN_DMA_CH_CTRL, ctrl);

    // Descriptors 0 and 1 complete in turn, and descriptor 1 is not
    // written back before it was fetched again. Descriptor 0 counts the
    // frames dropped on the old ring since the last completion.
    wait_own_clear(ch, RESTART_RING, done_at);
    status = dmem_word32(RESTART_RING + 12);
    if (subst_first < 0) subst_first = subst_mark;
    if (!status[`RDN_DMA_DSTAT_DONE] || status[`RDN_DMA_DSTAT_SLIP] != (subst_mark != subst_first) ||
        int'(status[`RDN_DMA_DSTAT_SUBST]) != subst_mark - subst_first || status[`RDN_DMA_DSTAT_AXI_ERR] ||
        status[`RDN_DMA_DSTAT_DATA_ERR])
      begin errors++; $error("%s: descriptor 0 status 0x%08h", name, status); end
    if (dmem_writes_since(RESTART_RING + 16, 16, rise_at) != 0)
      begin errors++; $error("%s: descriptor 1 written back before it was fetched again", name); end
    wait_own_clear(ch, RESTART_RING + 16, done_at);
    status = dmem_word32(RESTART_RING + 28);
    if (!status[`RDN_DMA_DSTAT_DONE] || status[`RDN_DMA_DSTAT_SLIP])
      begin errors++; $error("%s: descriptor 1 status 0x%08h", name, status); end
    ch_write(ch, `RDN_DMA_CH_CTRL, ctrl & ~32'h1);
    wait_busy_clear(ch, name);
    repeat (50) @(posedge clk);

    // RX and copy: descriptors 0 and 1 whole, a prefix of 2, nothing else
    moved = 0;
    if (kind != `RDN_DMA_KIND_TX) begin
      for (int d = 0; d < 3; d++) begin
        filled[d] = restart_written(d, width, lens[d], name);
        moved += filled[d];
        for (int i = filled[d] * width; i < 64; i++)
          if (dmem_word32(restart_buf(d) + i * 4) !== restart_marker(d, i))
            begin errors++; $error("%s: buffer %0d word %0d, past its frames, overwritten", name, d, i); end
      end
      if (filled[0] != lens[0] || filled[1] != lens[1])
        begin errors++; $error("%s: %0d, %0d and %0d frames written into the three buffers after the rise", name,
                               filled[0], filled[1], filled[2]); end
      first = dmem_word32(restart_buf(0));
      rx_id = int'(first[28:16]);
      for (int d = 0; d < 3; d++)
        for (int i = 0; i < filled[d] * width; i++) begin
          automatic logic [31:0] got = dmem_word32(restart_buf(d) + i * 4);
          automatic logic [31:0] expected = (kind == `RDN_DMA_KIND_RX) ? sample_word(ep, rx_id, i % width) :
                                                                          copy_word(1, d, i);
          if (got !== expected)
            begin errors++; $error("%s: buffer %0d word %0d 0x%08h, expected 0x%08h", name, d, i, got, expected); end
          if (i % width == width - 1) rx_id++;
        end
    end else begin
      // TX: the sink sees descriptor 0, then descriptor 1 and a prefix of 2
      automatic int d = 0;
      automatic int f = 0;
      if (win_words != 0) begin errors++; $error("%s: %0d DMEM writes into TX buffers", name, win_words); end
      for (int i = sink_mark; i < snk_frames[ep].size() && d <= 2; i++) begin
        automatic logic [31:0] head = snk_frames[ep][i][0];
        if (head == 0) begin
          errors++;
          $error("%s: silent frame after %0d frames of descriptor %0d", name, f, d);
        end else if (int'(head[28:16]) != restart_tx_base[d] + f) begin
          errors++;
          $error("%s: sink frame %0d after %0d frames of descriptor %0d", name, int'(head[28:16]), f, d);
          d = 3;
        end else begin
          moved++;
          f++;
          if (f == lens[d]) begin
            d++;
            f = 0;
          end
        end
      end
      if (d < 2) begin errors++; $error("%s: sink stopped in descriptor %0d", name, d); end
    end

    // CH_FRAMES counts every frame moved, CH_SUBST only dropped ones
    ch_read(ch, `RDN_DMA_CH_FRAMES, value);
    if (int'(value) - frames_mark != moved)
      begin errors++; $error("%s: CH_FRAMES grew by %0d for %0d frames moved", name, int'(value) - frames_mark, moved); end
    ch_read(ch, `RDN_DMA_CH_SUBST, value);
    if (int'(value) != subst_mark)
      begin errors++; $error("%s: CH_SUBST grew by %0d with every descriptor owned", name, int'(value) - subst_mark); end
    quiet_on = 1'b0;
    win_lo = -1;
    win_hi = -1;
    if (kind == `RDN_DMA_KIND_RX) src_on[ep] = 1'b0;
    if (kind == `RDN_DMA_KIND_TX) snk_on[ep] = 1'b0;
    channel_reset(ch);
    for (int d = 0; d < 3; d++) desc_w1.delete(RESTART_RING + 16 * d);
    $display("%0t %s: %0d frames moved into the rebuilt ring, descriptor engine in state %0d when caught", $time,
             name, moved, engine_state);
  endtask

  task automatic restart_stall(int kind, int ep, bit on);
    dmem_ready_pct = on ? 0 : 80;
    if (kind == `RDN_DMA_KIND_TX) snk_stall[ep] = on;
  endtask

  // ENABLE set while a channel reset is still in progress: once the reset
  // completes, the channel fetches at CH_RING
  task automatic enable_in_reset(int ch);
    logic [31:0] value;
    longint done_at;
    for (int i = 0; i < 16; i++) axi_put32(RESTART_SRC + i * 4, copy_word(2, 0, i));
    for (int i = 0; i < 16; i++) dmem_put32(restart_buf(0) + i * 4, restart_marker(0, i));
    put_desc(RESTART_RING, RESTART_SRC, 4, 4, 1'b1, 1'b1, restart_buf(0), 1'b0);
    ch_write(ch, `RDN_DMA_CH_RING, RESTART_RING);
    dmem_ready_pct = 0;
    ch_write(ch, `RDN_DMA_CH_CTRL, ctrl_word(`RDN_DMA_KIND_M2M, 0, 1'b0, 4, 1'b1));
    ch_write(ch, `RDN_DMA_CH_CTRL, 32'h2);
    ch_read(ch, `RDN_DMA_CH_CTRL, value);
    if (!value[`RDN_DMA_CTRL_RESET]) begin errors++; $error("channel %0d reset ended with its descriptor read held", ch); end
    ch_write(ch, `RDN_DMA_CH_CTRL, ctrl_word(`RDN_DMA_KIND_M2M, 0, 1'b0, 4, 1'b1));
    dmem_ready_pct = 80;
    wait_own_clear(ch, RESTART_RING, done_at);
    for (int i = 0; i < 16; i++)
      if (dmem_word32(restart_buf(0) + i * 4) !== copy_word(2, 0, i))
        begin errors++; $error("ENABLE set during a channel reset: destination word %0d 0x%08h", i,
                               dmem_word32(restart_buf(0) + i * 4)); end
    channel_reset(ch);
    $display("%0t ENABLE set during a channel reset: copied once the reset ended", $time);
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================
  initial begin
    logic [31:0] value;
    int rx0_id, rx2_id, dropped, silent, silent_rep;
    int bufs_a[2], bufs_b[2], bufs_c[2], bufs_d[2];
    bit bus_err;
    int flip_addr;
    int flip_mark;
    int fix_addr;
    int late_fix_addr;
    int fix_mark;
    bit flip_dst_axi;

    s_ep_valid = '0;
    s_ep_data = '0;
    s_ep_par = '0;
    s_ep_last = '0;
    m_ep_ready = '0;
    for (int i = 0; i < DMEM_WORDS; i++) dmem[i] = 64'(i) * 64'h0101_0101_0101_0101;
    for (int i = 0; i < AXI_WORDS; i++) axi_mem[i] = {4{32'(i)}};
    for (int ep = 0; ep < 8; ep++) begin
      snk_last_id[ep] = -1;
      snk_stall[ep] = 1'b0;
      snk_closed[ep] = 1'b0;
      snk_gaps[ep] = 0;
      snk_silent[ep] = 0;
      tx_refill_id[ep] = 0;
      src_on[ep] = 1'b0;
      snk_on[ep] = 1'b0;
      src_next_id[ep] = 0;
      src_cut_at[ep] = -1;
      src_withdraw_chan[ep] = -1;
      src_withdraw_quiet[ep] = 200;
      src_withdraw_behind[ep] = 1'b0;
      src_starve_at[ep] = -1;
      src_quiet[ep] = 0;
      src_cuts[ep] = 0;
      src_width[ep] = 1;
      snk_width[ep] = 1;
      src_period[ep] = 300;
      snk_period[ep] = 300;
    end

    repeat (10) @(posedge clk);
    rst_n = 1'b1;
    repeat (10) @(posedge clk);

    // register access rules
    reg_access(1'b0, 12'h004, 32'd0, value, bus_err);
    if (!bus_err) begin errors++; $error("unmapped register answered without error"); end

    // ------------------------------------------------------------------------
    // ping-pong rings: RX and TX in DMEM and in system memory
    // ------------------------------------------------------------------------
    bufs_a = '{32'h1000, 32'h1200};
    bufs_b = '{32'h1400, 32'h1600};
    bufs_c = '{32'h0004, 32'h0404};
    bufs_d = '{32'h0800, 32'h0C08};

    put_desc(32'h0100, bufs_a[0], 3, 4, 1'b0, 1'b1);
    put_desc(32'h0110, bufs_a[1], 3, 4, 1'b1, 1'b1);
    put_desc(32'h0200, bufs_c[0], 2, 5, 1'b0, 1'b1);
    put_desc(32'h0210, bufs_c[1], 2, 5, 1'b1, 1'b1);
    tx_fill(1, bufs_b[0], 4, 2, 1'b0, 0);
    tx_fill(1, bufs_b[1], 4, 2, 1'b0, 4);
    tx_refill_id[1] = 8;
    put_desc(32'h0300, bufs_b[0], 4, 2, 1'b0, 1'b1);
    put_desc(32'h0310, bufs_b[1], 4, 2, 1'b1, 1'b1);
    tx_fill(3, bufs_d[0], 3, 3, 1'b1, 0);
    tx_fill(3, bufs_d[1], 3, 3, 1'b1, 3);
    tx_refill_id[3] = 6;
    put_desc(32'h0400, bufs_d[0], 3, 3, 1'b0, 1'b1);
    put_desc(32'h0410, bufs_d[1], 3, 3, 1'b1, 1'b1);

    src_width[0] = 4;
    src_width[2] = 5;
    snk_width[1] = 2;
    snk_width[3] = 3;
    src_period[0] = 400;
    src_period[2] = 350;
    snk_period[1] = 300;
    snk_period[3] = 450;

    ch_write(0, `RDN_DMA_CH_RING, 32'h0100);
    ch_write(0, `RDN_DMA_CH_CTRL, ctrl_word(`RDN_DMA_KIND_RX, 0, 1'b0, 4));
    ch_write(0, `RDN_DMA_CH_RING, 32'h0180, 1'b1);
    ch_write(2, `RDN_DMA_CH_RING, 32'h0200);
    ch_write(2, `RDN_DMA_CH_CTRL, ctrl_word(`RDN_DMA_KIND_RX, 2, 1'b1, 5));
    ch_write(5, `RDN_DMA_CH_RING, 32'h0300);
    ch_write(5, `RDN_DMA_CH_CTRL, ctrl_word(`RDN_DMA_KIND_TX, 1, 1'b0, 2));
    ch_write(9, `RDN_DMA_CH_RING, 32'h0400);
    ch_write(9, `RDN_DMA_CH_CTRL, ctrl_word(`RDN_DMA_KIND_TX, 3, 1'b1, 3));
    src_on[0] = 1'b1;
    src_on[2] = 1'b1;
    snk_on[1] = 1'b1;
    snk_on[3] = 1'b1;

    rx0_id = 0;
    rx2_id = 0;
    fork
      begin
        rx_ring_check(0, 0, 32'h0100, bufs_a, 3, 4, 1'b0, 6, 0, rx0_id, dropped);
        if (dropped != 0) begin errors++; $error("channel 0 dropped %0d frames with descriptors ready", dropped); end
      end
      begin
        rx_ring_check(2, 2, 32'h0200, bufs_c, 2, 5, 1'b1, 6, 0, rx2_id, dropped);
        if (dropped != 0) begin errors++; $error("channel 2 dropped %0d frames with descriptors ready", dropped); end
      end
      begin
        tx_ring_run(5, 1, 32'h0300, bufs_b, 4, 2, 1'b0, 4, 0, silent_rep);
      end
      begin
        tx_ring_run(9, 3, 32'h0400, bufs_d, 3, 3, 1'b1, 4, 0, silent_rep);
      end
    join
    $display("%0t ping-pong done: RX %0d and %0d frames, AXI outstanding peak %0d", $time, rx0_id, rx2_id, axi_max_outstanding);

    // ------------------------------------------------------------------------
    // overrun: descriptors come back late, whole frames are dropped
    // ------------------------------------------------------------------------
    rx_ring_check(0, 0, 32'h0100, bufs_a, 3, 4, 1'b0, 4, 3000, rx0_id, dropped);
    ch_read(0, `RDN_DMA_CH_STATUS, value);
    if (dropped == 0 || !value[`RDN_DMA_ST_SLIP]) begin errors++; $error("overrun not reported: %0d dropped, status 0x%08h", dropped, value); end
    $display("%0t overrun: %0d frames dropped and resumed", $time, dropped);

    // ------------------------------------------------------------------------
    // AXI error: the next buffer of channel 2 sits in an error window
    // ------------------------------------------------------------------------
    // The failing descriptor has IRQ clear, because the error response
    // raises the channel interrupt on its own.
    axi_err_at = -1;
    axi_err_lo = bufs_c[1] & ~15;
    axi_err_hi = (bufs_c[1] & ~15) + 64;
    put_desc(32'h0200, bufs_c[0], 2, 5, 1'b0, 1'b1);
    put_desc(32'h0210, bufs_c[1], 2, 5, 1'b1, 1'b1, 0, 1'b0);
    begin
      automatic int waited = 0;
      logic [31:0] status;
      do begin
        @(posedge clk);
        waited++;
      end while (!dut.stopped_reg[2] && waited < 100000);
      ch_read(2, `RDN_DMA_CH_STATUS, value);
      if (!value[`RDN_DMA_ST_AXI_ERR]) begin errors++; $error("AXI error did not stop channel 2: 0x%08h", value); end
      if (err_events[`RDN_DMA_SYND_AXI] == 0) begin errors++; $error("AXI error not logged"); end

      waited = 0;
      while ((dmem_word32(32'h0214) & 32'h8000_0000) && waited < 100000) begin
        @(posedge clk);
        waited++;
      end
      repeat (200) @(posedge clk);
      status = dmem_word32(32'h021C);
      if (!status[`RDN_DMA_DSTAT_AXI_ERR] || status[`RDN_DMA_DSTAT_DONE])
        begin errors++; $error("descriptor stopped by the AXI error has status 0x%08h", status); end
      if (axi_err_at < 0 || irq_last[2] <= axi_err_at)
        begin errors++; $error("AXI error response at cycle %0d raised no interrupt on channel 2", axi_err_at); end
    end
    axi_err_lo = -1;
    axi_err_hi = -1;

    // ------------------------------------------------------------------------
    // channel reset in mid-transfer, while its other channels keep running
    // ------------------------------------------------------------------------
    begin
      int done_cycle;
      int outstanding_at_done;
      automatic int waited = 0;
      // catch channel 9 in the middle of a frame to its sink, and hold the sink
      while (!(dut.u_mover.drain_go_reg && dut.u_mover.chan_reg[dut.u_mover.drain_ptr_reg[1:0]] == 9 &&
               dut.u_mover.drain_index_reg != 0) && waited < 200000) begin
        @(posedge clk);
        waited++;
      end
      if (waited >= 200000) begin errors++; $error("channel 9 never seen in mid-frame"); end
      snk_stall[3] = 1'b1;
      ch_write(9, `RDN_DMA_CH_CTRL, 32'h2);
      ch_read(9, `RDN_DMA_CH_STATUS, value, 1'b1);
      ch_read(9, `RDN_DMA_CH_CTRL, value);
      if (!value[`RDN_DMA_CTRL_RESET]) begin errors++; $error("channel 9 reset finished with its frame held"); end
      snk_stall[3] = 1'b0;
      do ch_read(9, `RDN_DMA_CH_CTRL, value); while (value[`RDN_DMA_CTRL_RESET]);
      done_cycle = int'(cycles);
      // nothing of channel 9 may remain in the mover
      for (int k = 0; k < 4; k++) begin
        automatic int e = (int'(dut.u_mover.retire_ptr_reg) + k) % 4;
        if (k < int'(3'(dut.u_mover.alloc_ptr_reg - dut.u_mover.retire_ptr_reg)) && dut.u_mover.chan_reg[e] == 9)
          begin errors++; $error("channel 9 entry %0d still in flight after reset", e); end
      end
      if (dut.busy_reg[9]) begin errors++; $error("channel 9 busy after reset"); end
      ch_read(9, `RDN_DMA_CH_STATUS, value);
      if (value[3:0] != 0) begin errors++; $error("channel 9 status after reset 0x%08h", value); end
      repeat (2000) @(posedge clk);
      foreach (dmem_writes[w]) if (dmem_writes[w] > done_cycle && w >= 32'h0400 / 8 && w < 32'h0420 / 8)
        begin errors++; $error("descriptor write of channel 9 after its reset"); end
      // reset channel 2 out of its error stop as well
      ch_write(2, `RDN_DMA_CH_CTRL, 32'h2);
      do ch_read(2, `RDN_DMA_CH_CTRL, value); while (value[`RDN_DMA_CTRL_RESET]);
      ch_read(2, `RDN_DMA_CH_STATUS, value);
      if (value[`RDN_DMA_ST_AXI_ERR]) begin errors++; $error("channel 2 still stopped after reset"); end
      outstanding_at_done = axi_outstanding;
      src_on[2] = 1'b0;
    end

    // ------------------------------------------------------------------------
    // resets in the middle of a DMEM write frame and of an AXI write burst
    // ------------------------------------------------------------------------
    begin
      automatic int waited = 0;
      int kill_cycle;
      int done_cycle;
      int late_writes;

      // channel 0 writes a frame into DMEM while the port stalls
      put_desc(32'h0100, bufs_a[0], 3, 4, 1'b0, 1'b1);
      put_desc(32'h0110, bufs_a[1], 3, 4, 1'b1, 1'b1);
      while (!(dut.u_mover.drain_go_reg && dut.u_mover.chan_reg[dut.u_mover.drain_ptr_reg[1:0]] == 0 &&
               dut.u_mover.dst_reg[dut.u_mover.drain_ptr_reg[1:0]] == `RDN_DMA_END_DMEM &&
               dut.u_mover.drain_index_reg == 1) && waited < 400000) begin
        @(posedge clk);
        waited++;
      end
      if (waited >= 400000) begin errors++; $error("channel 0 never seen writing a frame"); end
      dmem_ready_pct = 0;
      ch_write(0, `RDN_DMA_CH_CTRL, 32'h2);
      kill_cycle = int'(cycles);
      dmem_ready_pct = 80;
      do ch_read(0, `RDN_DMA_CH_CTRL, value); while (value[`RDN_DMA_CTRL_RESET]);
      done_cycle = int'(cycles);
      repeat (2000) @(posedge clk);
      late_writes = 0;
      foreach (dmem_writes[w]) begin
        if (w >= 32'h1000 / 8 && w < 32'h1400 / 8) begin
          if (dmem_writes[w] > done_cycle) begin errors++; $error("DMEM write of channel 0 after its reset"); end
          if (dmem_writes[w] > kill_cycle) late_writes++;
        end
      end
      if (late_writes > 1) begin errors++; $error("channel 0 wrote %0d words after its reset", late_writes); end

      // channel 2 writes a burst to system memory while the interconnect stalls
      src_on[2] = 1'b1;
      put_desc(32'h0200, bufs_c[0], 2, 5, 1'b0, 1'b1);
      put_desc(32'h0210, bufs_c[1], 2, 5, 1'b1, 1'b1);
      ch_write(2, `RDN_DMA_CH_CTRL, ctrl_word(`RDN_DMA_KIND_RX, 2, 1'b1, 5));
      waited = 0;
      while (!(dut.u_mover.drain_go_reg && dut.u_mover.chan_reg[dut.u_mover.drain_ptr_reg[1:0]] == 2 &&
               dma_aw_valid) && waited < 400000) begin
        @(posedge clk);
        waited++;
      end
      if (waited >= 400000) begin errors++; $error("channel 2 never seen in a write burst"); end
      axi_ready_pct = 0;
      w_watch = 1'b1;
      ch_write(2, `RDN_DMA_CH_CTRL, 32'h2);
      axi_ready_pct = 70;
      do ch_read(2, `RDN_DMA_CH_CTRL, value); while (value[`RDN_DMA_CTRL_RESET]);
      w_watch = 1'b0;
      if (axi_outstanding != 0 || aw_q.size() != 0) begin errors++; $error("AXI transactions left after the reset of channel 2: %0d", axi_outstanding); end
      if (w_zero_beats == 0) begin errors++; $error("no burst was finished with empty strobes"); end
      src_on[2] = 1'b0;
    end

    // ------------------------------------------------------------------------
    // underrun: channel 5 runs out of descriptors and sends silence
    // ------------------------------------------------------------------------
    begin
      int silent_seen;
      tx_ring_run(5, 1, 32'h0300, bufs_b, 4, 2, 1'b0, 4, 3000, silent_rep);
      repeat (3000) @(posedge clk);
      silent_seen = snk_silent[1];
      if (silent_seen == 0 || silent_rep == 0) begin errors++; $error("underrun: %0d silent frames, %0d reported", silent_seen, silent_rep); end
      $display("%0t underrun: %0d silent frames seen, %0d reported", $time, silent_seen, silent_rep);
    end

    // ------------------------------------------------------------------------
    // memory to memory on four channels at once, both directions
    // ------------------------------------------------------------------------
    // Each copy ring is one owned descriptor followed by an empty one, and
    // only channels 12 and 14 ask for the completion interrupt.
    begin
      automatic int waited = 0;
      int irq_mark[4];
      int flip_chan;
      axi_max_outstanding = axi_outstanding;
      for (int k = 0; k < 4; k++) begin
        for (int i = 0; i < 64; i++) begin
          dmem_put32(32'h2000 + k * 32'h400 + i * 4, 32'hC0DE_0000 + k * 256 + i);
          axi_put32(32'h8000 + k * 32'h400 + i * 4, 32'hFEED_0000 + k * 256 + i);
        end
        if (k < 2) put_desc(32'h0500 + k * 32, 32'h2000 + k * 32'h400, 4, 16, 1'b0, 1'b1, 32'h3004 + k * 32'h400, k % 2 == 0);
        else put_desc(32'h0500 + k * 32, 32'h8000 + k * 32'h400, 4, 16, 1'b0, 1'b1, 32'h2100 + k * 32'h400, k % 2 == 0);
        put_desc(32'h0510 + k * 32, 0, 1, 1, 1'b0, 1'b0);
        ch_write(12 + k, `RDN_DMA_CH_RING, 32'h0500 + k * 32);
        irq_mark[k] = irq_events[12 + k];
      end
      for (int k = 0; k < 4; k++)
        ch_write(12 + k, `RDN_DMA_CH_CTRL, ctrl_word(`RDN_DMA_KIND_M2M, 0, 1'b0, 16, k >= 2));

      // flip two stored bits of one sample of a filled entry that waits
      // behind the drain, then one bit of a later entry. The double flip goes
      // to channel 13 or 15, whose completion interrupts are off, so the
      // interrupt of the muted frame is seen alone.
      flip_mark = err_events[`RDN_DMA_SYND_DATA];
      fix_mark = err_events[`RDN_DMA_SYND_CORR];
      flip_addr = -1;
      flip_chan = -1;
      while (flip_addr < 0 && waited < 200000) begin
        @(posedge clk);
        waited++;
        for (int k = 1; k < 4; k++) begin
          automatic int e = (int'(dut.u_mover.drain_ptr_reg) + k) % 4;
          if (flip_addr < 0 && k < int'(3'(dut.u_mover.fill_ptr_reg - dut.u_mover.drain_ptr_reg)) &&
              dut.u_mover.filled_reg[e] && !dut.u_mover.silent_reg[e] &&
              dut.u_mover.chan_reg[e][0]) begin
            flip_addr = int'(dut.u_mover.dst_addr_reg[e]);
            flip_chan = int'(dut.u_mover.chan_reg[e]);
            flip_dst_axi = (dut.u_mover.dst_reg[e] == `RDN_DMA_END_AXI);
            dut.u_mover.u_buf.buf_reg[e*16+3][5] = !dut.u_mover.u_buf.buf_reg[e*16+3][5];
            dut.u_mover.u_buf.buf_reg[e*16+3][36] = !dut.u_mover.u_buf.buf_reg[e*16+3][36];
          end
        end
      end
      if (flip_addr < 0) begin errors++; $error("no filled entry waited for the drain"); end
      fix_addr = -1;
      while (fix_addr < 0 && waited < 200000) begin
        @(posedge clk);
        waited++;
        for (int k = 1; k < 4; k++) begin
          automatic int e = (int'(dut.u_mover.drain_ptr_reg) + k) % 4;
          if (fix_addr < 0 && k < int'(3'(dut.u_mover.fill_ptr_reg - dut.u_mover.drain_ptr_reg)) &&
              dut.u_mover.filled_reg[e] && !dut.u_mover.silent_reg[e] &&
              int'(dut.u_mover.dst_addr_reg[e]) != flip_addr) begin
            fix_addr = int'(dut.u_mover.dst_addr_reg[e]);
            dut.u_mover.u_buf.buf_reg[e*16+9][17] = !dut.u_mover.u_buf.buf_reg[e*16+9][17];
          end
        end
      end
      if (fix_addr < 0) begin errors++; $error("no second filled entry waited for the drain"); end

      // one flip in the last sample of a clean frame once its drain has begun
      late_fix_addr = -1;
      while (late_fix_addr < 0 && waited < 200000) begin
        automatic int e = int'(dut.u_mover.drain_ptr_reg[1:0]);
        @(posedge clk);
        waited++;
        e = int'(dut.u_mover.drain_ptr_reg[1:0]);
        if (dut.u_mover.drain_go_reg && dut.u_mover.drain_index_reg == 4'd0 &&
            dut.u_mover.w_beat_reg == 4'd0 && !dut.u_mover.drain_mute_reg &&
            !dut.u_mover.drain_corr_reg && !dut.u_mover.silent_reg[e] &&
            dut.u_mover.count_reg[e] == 4'd15 &&
            int'(dut.u_mover.dst_addr_reg[e]) != flip_addr && int'(dut.u_mover.dst_addr_reg[e]) != fix_addr) begin
          late_fix_addr = int'(dut.u_mover.dst_addr_reg[e]);
          dut.u_mover.u_buf.buf_reg[e*16+15][21] = !dut.u_mover.u_buf.buf_reg[e*16+15][21];
        end
      end
      if (late_fix_addr < 0) begin errors++; $error("no clean frame found in its drain"); end
      waited = 0;
      while (((dmem_word32(32'h0504) | dmem_word32(32'h0524) | dmem_word32(32'h0544) |
               dmem_word32(32'h0564)) & 32'h8000_0000) && waited < 200000) begin
        @(posedge clk);
        waited++;
      end
      repeat (200) @(posedge clk);

      // completion interrupts follow the IRQ flag, and the muted frame raises one
      for (int k = 0; k < 4; k++) begin
        automatic bit expected = (k % 2 == 0) || (12 + k == flip_chan);
        if (expected && irq_events[12 + k] == irq_mark[k])
          begin errors++; $error("copy channel %0d raised no interrupt", 12 + k); end
        if (!expected && irq_events[12 + k] != irq_mark[k])
          begin errors++; $error("copy channel %0d raised %0d interrupts with IRQ clear", 12 + k, irq_events[12 + k] - irq_mark[k]); end
      end
      for (int k = 0; k < 4; k++)
        for (int i = 0; i < 64; i++) begin
          automatic logic [31:0] got = (k < 2) ? axi_word32(32'h3004 + k * 32'h400 + i * 4) :
                                                 dmem_word32(32'h2100 + k * 32'h400 + i * 4);
          automatic logic [31:0] expected = (k < 2) ? 32'hC0DE_0000 + k * 256 + i : 32'hFEED_0000 + k * 256 + i;
          automatic int dst = (k < 2) ? 32'h3004 + k * 32'h400 + i * 4 : 32'h2100 + k * 32'h400 + i * 4;
          // the frame with the flipped bit arrives muted
          if (dst >= flip_addr && dst < flip_addr + 64 && flip_dst_axi == (k < 2)) expected = 32'd0;
          if (got !== expected) begin errors++; $error("copy %0d word %0d: 0x%08h, expected 0x%08h", k, i, got, expected); end
        end
      $display("%0t copies done, AXI outstanding peak %0d, flipped frame at 0x%05h", $time,
               axi_max_outstanding, flip_addr);
      if (err_events[`RDN_DMA_SYND_DATA] != flip_mark + 1) begin errors++; $error("entry double-bit error not logged once"); end
      if (err_events[`RDN_DMA_SYND_CORR] != fix_mark + 2)
        begin errors++; $error("%0d corrected entries logged, expected 2 (one judged, one after the judgement)", err_events[`RDN_DMA_SYND_CORR] - fix_mark); end
      if (axi_max_outstanding < 3 || axi_max_outstanding > 4) begin errors++; $error("AXI outstanding peak %0d", axi_max_outstanding); end
      for (int k = 0; k < 4; k++) ch_write(12 + k, `RDN_DMA_CH_CTRL, 32'h2);
    end

    // ------------------------------------------------------------------------
    // reset of a copy channel whose frame waits to fill from system memory
    // ------------------------------------------------------------------------
    // Slow DMEM reads keep channel 12 in the fill stage while a frame of
    // channel 14 waits behind it, so the reset comes before its read burst.
    begin
      automatic int waited = 0;
      bit caught;
      for (int k = 0; k < 4; k++) do ch_read(12 + k, `RDN_DMA_CH_CTRL, value); while (value[`RDN_DMA_CTRL_RESET]);
      for (int i = 0; i < 128; i++) begin
        dmem_put32(32'h2000 + i * 4, 32'hBEAD_0000 + i);
        axi_put32(32'h8800 + i * 4, 32'hFACE_0000 + i);
      end
      put_desc(32'h0600, 32'h2000, 8, 16, 1'b0, 1'b1, 32'h3400);
      put_desc(32'h0610, 0, 1, 1, 1'b0, 1'b0);
      put_desc(32'h0640, 32'h8800, 8, 16, 1'b0, 1'b1, 32'h2A00);
      put_desc(32'h0650, 0, 1, 1, 1'b0, 1'b0);
      ch_write(12, `RDN_DMA_CH_RING, 32'h0600);
      ch_write(14, `RDN_DMA_CH_RING, 32'h0640);
      dmem_ready_pct = 25;
      ch_write(12, `RDN_DMA_CH_CTRL, ctrl_word(`RDN_DMA_KIND_M2M, 0, 1'b0, 16));
      ch_write(14, `RDN_DMA_CH_CTRL, ctrl_word(`RDN_DMA_KIND_M2M, 0, 1'b0, 16, 1'b1));
      caught = 1'b0;
      while (!caught && waited < 200000) begin
        automatic int fill_entry = int'(dut.u_mover.fill_ptr_reg[1:0]);
        automatic int queued = int'(3'(dut.u_mover.alloc_ptr_reg - dut.u_mover.fill_ptr_reg));
        @(posedge clk);
        waited++;
        if (queued >= 2 && dut.u_mover.chan_reg[fill_entry] == 12 &&
            dut.u_mover.src_reg[fill_entry] == `RDN_DMA_END_DMEM &&
            int'(dut.u_mover.fill_index_reg) + 4 <= int'(dut.u_mover.count_reg[fill_entry]))
          for (int k = 1; k < queued; k++)
            if (dut.u_mover.chan_reg[(fill_entry + k) % 4] == 14) caught = 1'b1;
      end
      if (!caught) begin errors++; $error("channel 14 never seen waiting behind a DMEM fill"); end
      dmem_ready_pct = 0;
      ch_write(14, `RDN_DMA_CH_CTRL, 32'h2);
      repeat (20) @(posedge clk);
      dmem_ready_pct = 80;
      waited = 0;
      do begin
        ch_read(14, `RDN_DMA_CH_CTRL, value);
        waited++;
      end while (value[`RDN_DMA_CTRL_RESET] && waited < 20000);
      if (value[`RDN_DMA_CTRL_RESET]) begin errors++; $error("reset of channel 14 never finished"); end
      if (dut.busy_reg[14]) begin errors++; $error("channel 14 busy after reset"); end

      // channel 12 completes its copy in full
      waited = 0;
      while ((dmem_word32(32'h0604) & 32'h8000_0000) && waited < 200000) begin
        @(posedge clk);
        waited++;
      end
      begin
        automatic int wrong = 0;
        for (int i = 0; i < 128; i++) if (axi_word32(32'h3400 + i * 4) !== 32'hBEAD_0000 + i) wrong++;
        if (wrong != 0) begin errors++; $error("copy of channel 12: %0d words wrong", wrong); end
      end
      ch_write(12, `RDN_DMA_CH_CTRL, 32'h2);
      waited = 0;
      do begin
        ch_read(12, `RDN_DMA_CH_CTRL, value);
        waited++;
      end while (value[`RDN_DMA_CTRL_RESET] && waited < 20000);
      if (value[`RDN_DMA_CTRL_RESET]) begin errors++; $error("reset of channel 12 never finished"); end
    end

    // ------------------------------------------------------------------------
    // frames that cross a 4 KiB boundary of system memory, both directions
    // ------------------------------------------------------------------------
    // Frame 0 of each copy straddles the boundary, so it goes out as two
    // bursts. The bound checkers hold every burst inside its 4 KiB page.
    begin
      automatic int waited = 0;
      automatic int wrong = 0;
      automatic int split_bursts = 0;
      for (int k = 0; k < 2; k++) begin
        ch_write(12 + 2 * k, `RDN_DMA_CH_CTRL, 32'h2);
        do ch_read(12 + 2 * k, `RDN_DMA_CH_CTRL, value); while (value[`RDN_DMA_CTRL_RESET]);
      end
      for (int i = 0; i < 64; i++) begin
        dmem_put32(32'h2800 + i * 4, 32'hA5A5_0000 + i);
        axi_put32(32'h4FF0 + i * 4, 32'hDEAD_0000 + i);
        axi_put32(32'h6FE8 + i * 4, 32'h5A5A_0000 + i);
        dmem_put32(32'h2C00 + i * 4, 32'd0);
      end
      put_desc(32'h0700, 32'h2800, 4, 16, 1'b0, 1'b1, 32'h4FF4);
      put_desc(32'h0710, 0, 1, 1, 1'b0, 1'b0);
      put_desc(32'h0740, 32'h6FE8, 4, 16, 1'b0, 1'b1, 32'h2C00);
      put_desc(32'h0750, 0, 1, 1, 1'b0, 1'b0);
      ch_write(12, `RDN_DMA_CH_RING, 32'h0700);
      ch_write(14, `RDN_DMA_CH_RING, 32'h0740);
      ch_write(12, `RDN_DMA_CH_CTRL, ctrl_word(`RDN_DMA_KIND_M2M, 0, 1'b0, 16));
      ch_write(14, `RDN_DMA_CH_CTRL, ctrl_word(`RDN_DMA_KIND_M2M, 0, 1'b0, 16, 1'b1));
      while (((dmem_word32(32'h0704) | dmem_word32(32'h0744)) & 32'h8000_0000) && waited < 200000) begin
        @(posedge clk);
        waited++;
        if (dma_aw_valid && dma_aw_ready && dma_aw_addr == 32'h5000) split_bursts++;
        if (dma_ar_valid && dma_ar_ready && dma_ar_addr == 32'h7000) split_bursts++;
      end
      if (waited >= 200000) begin errors++; $error("copies across 4 KiB never completed"); end
      repeat (200) @(posedge clk);
      for (int i = 0; i < 64; i++) begin
        if (axi_word32(32'h4FF4 + i * 4) !== 32'hA5A5_0000 + i) wrong++;
        if (dmem_word32(32'h2C00 + i * 4) !== 32'h5A5A_0000 + i) wrong++;
      end
      if (axi_word32(32'h4FF0) !== 32'hDEAD_0000) wrong++;
      if (wrong != 0) begin errors++; $error("copies across 4 KiB: %0d words wrong", wrong); end
      if (split_bursts != 2) begin errors++; $error("%0d bursts started at a 4 KiB boundary, expected 2", split_bursts); end
      for (int k = 0; k < 2; k++) begin
        automatic logic [31:0] status = dmem_word32(32'h070C + k * 32'h40);
        if (!status[`RDN_DMA_DSTAT_DONE] || status[`RDN_DMA_DSTAT_AXI_ERR] || status[`RDN_DMA_DSTAT_DATA_ERR])
          begin errors++; $error("copy across 4 KiB %0d: descriptor status 0x%08h", k, status); end
      end
      $display("%0t copies across 4 KiB done, %0d split bursts", $time, split_bursts);
      for (int k = 0; k < 2; k++) ch_write(12 + 2 * k, `RDN_DMA_CH_CTRL, 32'h2);
    end

    // ------------------------------------------------------------------------
    // uncorrectable DMEM word under a TX frame: the frame goes out muted
    // ------------------------------------------------------------------------
    begin
      automatic int mark = err_events[`RDN_DMA_SYND_DATA];
      // the muted frames leave gaps, so the sink order check restarts here
      tx_fill(1, bufs_b[0], 4, 2, 1'b0, tx_refill_id[1]);
      tx_fill(1, bufs_b[1], 4, 2, 1'b0, tx_refill_id[1] + 4);
      tx_refill_id[1] += 8;
      snk_resync[1] = 1'b1;
      dmem_poison[bufs_b[0] / 8] = 1'b1;
      dmem_poison[bufs_b[1] / 8] = 1'b1;
      put_desc(32'h0300, bufs_b[0], 4, 2, 1'b0, 1'b1);
      put_desc(32'h0310, bufs_b[1], 4, 2, 1'b1, 1'b1);
      repeat (8000) @(posedge clk);
      if (err_events[`RDN_DMA_SYND_DATA] == mark) begin errors++; $error("poisoned DMEM read not reported"); end
      ch_read(5, `RDN_DMA_CH_STATUS, value);
      if (!value[`RDN_DMA_ST_DATA_ERR]) begin errors++; $error("data error not in channel status"); end
    end

    // ------------------------------------------------------------------------
    // one channel per endpoint: channel 5 serves sink 1
    // ------------------------------------------------------------------------
    begin
      automatic logic [31:0] tx_ep2 = ctrl_word(`RDN_DMA_KIND_TX, 2, 1'b0, 2);
      automatic logic [31:0] tx_ep1 = ctrl_word(`RDN_DMA_KIND_TX, 1, 1'b0, 2);
      automatic logic [31:0] rx_ep1 = ctrl_word(`RDN_DMA_KIND_RX, 1, 1'b0, 2);
      put_desc(32'h0600, bufs_b[0], 1, 2, 1'b1, 1'b0);
      ch_write(7, `RDN_DMA_CH_RING, 32'h0600);
      snk_stall[2] = 1'b1;
      ep_refused_chan.delete();

      // a second TX channel on sink 1 is refused and changes nothing
      ch_write(7, `RDN_DMA_CH_CTRL, tx_ep1, 1'b1);
      ch_read(7, `RDN_DMA_CH_CTRL, value);
      if (value != 0) begin errors++; $error("refused CH_CTRL write took effect: 0x%08h", value); end
      ch_read(7, `RDN_DMA_CH_STATUS, value);
      if (value[`RDN_DMA_ST_STARVED]) begin errors++; $error("refused channel started"); end

      // an RX channel may share the endpoint number
      ch_write(7, `RDN_DMA_CH_CTRL, rx_ep1);
      ch_write(7, `RDN_DMA_CH_CTRL, 32'h2);

      // an enabled channel may not move onto a served endpoint
      ch_write(7, `RDN_DMA_CH_CTRL, tx_ep2);
      ch_write(7, `RDN_DMA_CH_CTRL, tx_ep1, 1'b1);
      ch_read(7, `RDN_DMA_CH_CTRL, value);
      if (value != tx_ep2) begin errors++; $error("refused move took effect: 0x%08h", value); end

      // a reset is never refused
      ch_write(7, `RDN_DMA_CH_CTRL, tx_ep1 | 32'h2);
      do ch_read(7, `RDN_DMA_CH_CTRL, value); while (value[`RDN_DMA_CTRL_RESET]);
      if (value != 0) begin errors++; $error("channel reset left CH_CTRL 0x%08h", value); end

      // once channel 5 is disabled, sink 1 is free
      ch_write(5, `RDN_DMA_CH_CTRL, tx_ep1 & ~32'h1);
      ch_write(7, `RDN_DMA_CH_CTRL, tx_ep1);
      ch_write(5, `RDN_DMA_CH_CTRL, tx_ep1, 1'b1);
      ch_write(7, `RDN_DMA_CH_CTRL, 32'h2);
      ch_write(5, `RDN_DMA_CH_CTRL, 32'h2);
      repeat (50) @(posedge clk);
      snk_stall[2] = 1'b0;

      if (ep_refused_chan.size() != 3 || ep_refused_uncorr)
        begin errors++; $error("%0d endpoint refusals logged, expected 3 correctable", ep_refused_chan.size()); end
      else if (ep_refused_chan[0] != 7 || ep_refused_chan[1] != 7 || ep_refused_chan[2] != 5)
        begin errors++; $error("endpoint refusals logged for channels %0d, %0d and %0d", ep_refused_chan[0],
                               ep_refused_chan[1], ep_refused_chan[2]); end
      $display("%0t endpoint refusals: %0d logged", $time, ep_refused_chan.size());
    end

    // ------------------------------------------------------------------------
    // RX frames cut by a reset of their source
    // ------------------------------------------------------------------------
    // The source drops valid inside a frame, withdraws a frame that a job
    // already waits for, and once stays silent after the cut while a copy
    // channel must still run. Each cut frame takes its buffer place as zeros.
    begin
      automatic int next_id;
      automatic int zero_frames = 0;
      automatic int zeros;
      automatic int cut_mark = src_cuts[0];
      automatic int skip_mark;
      automatic int err_mark = err_log_synd.size();
      automatic int irq_mark;
      automatic int waited;
      int bufs_e[2];
      bufs_e = '{32'h4000, 32'h4200};
      ch_write(0, `RDN_DMA_CH_CTRL, 32'h2);
      do ch_read(0, `RDN_DMA_CH_CTRL, value); while (value[`RDN_DMA_CTRL_RESET]);
      put_desc(32'h0780, bufs_e[0], 4, 4, 1'b0, 1'b1);
      put_desc(32'h0790, bufs_e[1], 4, 4, 1'b1, 1'b1);
      src_width[0] = 4;
      src_period[0] = 90;
      src_on[0] = 1'b0;
      repeat (200) @(posedge clk);
      src_queued[0] = 0;
      src_pos[0] = 0;
      next_id = src_next_id[0];
      ring_slot[0] = 0;
      irq_mark = irq_events[0];
      ch_write(0, `RDN_DMA_CH_RING, 32'h0780);
      ch_write(0, `RDN_DMA_CH_CTRL, ctrl_word(`RDN_DMA_KIND_RX, 0, 1'b0, 4));
      src_on[0] = 1'b1;
      rx_cut_check(0, 0, 32'h0780, bufs_e, 4, 4, 1, next_id, zeros);
      zero_frames += zeros;

      // cut after the second sample, then a withdrawn offer
      src_cut_at[0] = 1;
      rx_cut_check(0, 0, 32'h0780, bufs_e, 4, 4, 2, next_id, zeros);
      zero_frames += zeros;
      src_withdraw_chan[0] = 0;
      rx_cut_check(0, 0, 32'h0780, bufs_e, 4, 4, 2, next_id, zeros);
      zero_frames += zeros;
      if (src_cut_at[0] >= 0 || src_withdraw_chan[0] >= 0) begin errors++; $error("source 0 was never cut"); end

      // A withdrawn offer whose job waits behind a copy stalled on DMEM, with
      // the source offering again at once: the job takes the next frame, and
      // the withdrawn one is counted without a place in the ring.
      for (int i = 0; i < 256; i++) dmem_put32(32'h3400 + i * 4, 32'h0C08_0000 + i);
      put_desc(32'h07C0, 32'h3400, 16, 16, 1'b0, 1'b1, 32'hB400);
      put_desc(32'h07D0, 0, 1, 1, 1'b0, 1'b0);
      ch_write(12, `RDN_DMA_CH_RING, 32'h07C0);
      src_withdraw_quiet[0] = 2;
      src_withdraw_behind[0] = 1'b1;
      src_withdraw_chan[0] = 0;
      skip_mark = ring_skipped;
      ch_write(12, `RDN_DMA_CH_CTRL, ctrl_word(`RDN_DMA_KIND_M2M, 0, 1'b0, 16));
      rx_cut_check(0, 0, 32'h0780, bufs_e, 4, 4, 2, next_id, zeros);
      zero_frames += zeros;
      if (src_withdraw_chan[0] >= 0) begin errors++; $error("source 0 never withdrew an offer behind a stalled fill"); end
      if (ring_skipped != skip_mark + 1) begin errors++; $error("withdrawn frame behind a stalled fill: %0d frames missing from the ring, expected 1", ring_skipped - skip_mark); end
      src_withdraw_quiet[0] = 200;
      src_withdraw_behind[0] = 1'b0;
      src_withdraw_chan[0] = -1;
      ch_write(12, `RDN_DMA_CH_CTRL, 32'h2);
      do ch_read(12, `RDN_DMA_CH_CTRL, value); while (value[`RDN_DMA_CTRL_RESET]);

      // cut, and the source stays silent while a copy must complete
      for (int i = 0; i < 16; i++) dmem_put32(32'h3000 + i * 4, 32'h0C07_0000 + i);
      put_desc(32'h0680, 32'h3000, 1, 16, 1'b0, 1'b1, 32'hB000);
      put_desc(32'h0690, 0, 1, 1, 1'b0, 1'b0);
      ch_write(12, `RDN_DMA_CH_RING, 32'h0680);
      src_cut_at[0] = 2;
      waited = 0;
      while (src_cut_at[0] >= 0 && waited < 20000) begin
        @(posedge clk);
        waited++;
      end
      src_on[0] = 1'b0;
      src_queued[0] = 0;
      ch_write(12, `RDN_DMA_CH_CTRL, ctrl_word(`RDN_DMA_KIND_M2M, 0, 1'b0, 16));
      waited = 0;
      while ((dmem_word32(32'h0684) & 32'h8000_0000) && waited < 5000) begin
        @(posedge clk);
        waited++;
      end
      if (dmem_word32(32'h0684) & 32'h8000_0000)
        begin errors++; $error("copy channel 12 stalled behind the cut frame of source 0 for %0d cycles", waited); end
      if (dut.busy_reg[0]) begin errors++; $error("channel 0 still waits on its cut frame"); end
      src_on[0] = 1'b1;
      rx_cut_check(0, 0, 32'h0780, bufs_e, 4, 4, 2, next_id, zeros);
      zero_frames += zeros;

      if (src_cuts[0] - cut_mark != 4 || zero_frames != 4)
        begin errors++; $error("%0d frames cut, %0d zero frames in the ring", src_cuts[0] - cut_mark, zero_frames); end
      ch_read(0, `RDN_DMA_CH_STATUS, value);
      if (!value[`RDN_DMA_ST_SLIP] || value[`RDN_DMA_ST_DATA_ERR])
        begin errors++; $error("channel 0 status after cut frames 0x%08h", value); end
      ch_read(0, `RDN_DMA_CH_SUBST, value);
      if (value != 4) begin errors++; $error("channel 0 counted %0d substituted frames, expected 4", value); end
      if (irq_events[0] - irq_mark < 4) begin errors++; $error("cut frames raised %0d interrupts", irq_events[0] - irq_mark); end
      if (err_log_synd.size() != err_mark) begin errors++; $error("cut frames logged %0d error events", err_log_synd.size() - err_mark); end
      $display("%0t cut frames: %0d, each written as zeros or skipped, and counted", $time, zero_frames);

      // A source that starves after the second sample of a frame, with no
      // reset: the frame is cut and counted, and its rest, offered later, is
      // a frame whose last flag comes early, muted and logged as a data error.
      begin
        automatic int slot = ring_slot[0];
        automatic int id = next_id;
        automatic int zeros_seen = 0;
        automatic int subst_seen = 0;
        automatic bit data_err_seen = 1'b0;
        automatic int data_mark = err_events[`RDN_DMA_SYND_DATA];
        src_starve_at[0] = 1;
        for (int d = 0; d < 2; d++) begin
          automatic int desc = 32'h0780 + slot * 16;
          automatic int waited = 0;
          logic [31:0] status;
          while ((dmem_word32(desc + 4) & 32'h8000_0000) && waited < 100000) begin
            @(posedge clk);
            waited++;
          end
          status = dmem_word32(desc + 12);
          subst_seen += int'(status[`RDN_DMA_DSTAT_SUBST]);
          if (status[`RDN_DMA_DSTAT_DATA_ERR]) data_err_seen = 1'b1;
          for (int f = 0; f < 4; f++) begin
            bit zero = 1'b1;
            for (int p = 0; p < 4; p++) if (dmem_word32(bufs_e[slot] + (f * 4 + p) * 4) != 0) zero = 1'b0;
            if (zero) begin
              zeros_seen++;
              if (zeros_seen == 2) id++;
            end else begin
              for (int p = 0; p < 4; p++) begin
                automatic logic [31:0] got = dmem_word32(bufs_e[slot] + (f * 4 + p) * 4);
                if (got !== sample_word(0, id, p)) begin errors++; $error("starved source: buffer %0d frame %0d sample %0d 0x%08h, expected 0x%08h", slot, f, p, got, sample_word(0, id, p)); end
              end
              id++;
            end
          end
          put_desc(desc, bufs_e[slot], 4, 4, slot == 1, 1'b1);
          slot = 1 - slot;
          ring_slot[0] = slot;
        end
        next_id = id;
        if (src_starve_at[0] >= 0) begin errors++; $error("source 0 never starved"); end
        if (zeros_seen != 2 || subst_seen != 1 || !data_err_seen)
          begin errors++; $error("starved source: %0d zero frames, SUBST %0d, DATA_ERR %0d", zeros_seen, subst_seen, data_err_seen); end
        if (err_events[`RDN_DMA_SYND_DATA] != data_mark + 1)
          begin errors++; $error("starved source: %0d data errors logged", err_events[`RDN_DMA_SYND_DATA] - data_mark); end
        $display("%0t starved source: cut frame counted, its rest muted and logged", $time);
      end
      src_on[0] = 1'b0;
      ch_write(0, `RDN_DMA_CH_CTRL, 32'h2);
      ch_write(12, `RDN_DMA_CH_CTRL, 32'h2);
    end

    // ------------------------------------------------------------------------
    // an AXI error and a data error in one cycle: both are logged
    // ------------------------------------------------------------------------
    // Channel 12 reads a frame of 16 words from an AXI error window, and
    // channel 13 copies one poisoned DMEM word right behind it. The muted
    // frame of channel 12 retires in the cycle that the frame of channel 13
    // is checked, which the attempts vary until it happens.
    begin
      automatic int attempts = 0;
      automatic int met_mark;
      while (attempts < 8 && errors_met == 0) begin
        automatic int err_mark = err_log_synd.size();
        automatic int waited = 0;
        automatic int axi_at = -1;
        automatic int data_at = -1;
        met_mark = errors_met;
        attempts++;
        for (int k = 0; k < 2; k++) do ch_read(12 + k, `RDN_DMA_CH_CTRL, value); while (value[`RDN_DMA_CTRL_RESET]);
        dmem_ready_pct = 100 - 10 * (attempts % 4);
        axi_err_lo = 32'h9000;
        axi_err_hi = 32'h9040;
        dmem_poison[32'h3C00 / 8] = 1'b1;
        put_desc(32'h06C0, 32'h9000, 1, 16, 1'b0, 1'b1, 32'h3800, 1'b0);
        put_desc(32'h06D0, 0, 1, 1, 1'b0, 1'b0);
        put_desc(32'h06E0, 32'h3C00, 1, 1, 1'b0, 1'b1, 32'hA000, 1'b0);
        put_desc(32'h06F0, 0, 1, 1, 1'b0, 1'b0);
        ch_write(12, `RDN_DMA_CH_RING, 32'h06C0);
        ch_write(13, `RDN_DMA_CH_RING, 32'h06E0);
        ch_write(12, `RDN_DMA_CH_CTRL, ctrl_word(`RDN_DMA_KIND_M2M, 0, 1'b0, 16, 1'b1));
        repeat (attempts / 2) @(posedge clk);
        ch_write(13, `RDN_DMA_CH_CTRL, ctrl_word(`RDN_DMA_KIND_M2M, 0, 1'b0, 1));
        while ((!dut.stopped_reg[12] || (dmem_word32(32'h06E4) & 32'h8000_0000)) && waited < 20000) begin
          @(posedge clk);
          waited++;
        end
        repeat (50) @(posedge clk);
        for (int i = err_mark; i < err_log_synd.size(); i++) begin
          if (err_log_synd[i] == `RDN_DMA_SYND_AXI && err_log_addr[i] == 12 && axi_at < 0) axi_at = i;
          if (err_log_synd[i] == `RDN_DMA_SYND_DATA && err_log_addr[i] == 32'hA000 && data_at < 0) data_at = i;
        end
        if (err_log_synd.size() - err_mark != 2 || axi_at < 0 || data_at < 0)
          begin errors++; $error("attempt %0d: %0d events logged, AXI error %0s, data error %0s", attempts,
                                 err_log_synd.size() - err_mark, axi_at < 0 ? "missing" : "logged",
                                 data_at < 0 ? "missing" : "logged"); end
        else if (errors_met != met_mark && axi_at > data_at)
          begin errors++; $error("attempt %0d: the data error was logged ahead of the AXI error it met", attempts); end
        dmem_poison.delete(32'h3C00 / 8);
        axi_err_lo = -1;
        axi_err_hi = -1;
        for (int k = 0; k < 2; k++) ch_write(12 + k, `RDN_DMA_CH_CTRL, 32'h2);
      end
      dmem_ready_pct = 80;
      if (errors_met == 0) begin errors++; $error("no AXI error met a data error in one cycle in %0d attempts", attempts); end
      $display("%0t AXI and data errors met in %0d cycles, %0d attempts", $time, errors_met, attempts);
    end

    // ------------------------------------------------------------------------
    // a TX frame whose sink closes in its middle is dropped
    // ------------------------------------------------------------------------
    // Sink 1 closes, as a TDM port in port reset does, while the DMA offers
    // the second sample of a frame of channel 5, and stays closed while a
    // copy channel must complete. The DMA withdraws the offer and drops the
    // rest of the frame, which the descriptor counts in SUBST.
    begin
      automatic int waited = 0;
      automatic int err_mark = err_log_synd.size();
      automatic int gap_mark = snk_gaps[1];
      automatic int irq_mark;
      automatic int dropped_rep;
      do ch_read(5, `RDN_DMA_CH_CTRL, value); while (value[`RDN_DMA_CTRL_RESET]);
      dmem_poison.delete();
      tx_fill(1, bufs_b[0], 4, 2, 1'b0, tx_refill_id[1]);
      tx_fill(1, bufs_b[1], 4, 2, 1'b0, tx_refill_id[1] + 4);
      tx_refill_id[1] += 8;
      put_desc(32'h0300, bufs_b[0], 4, 2, 1'b0, 1'b1);
      put_desc(32'h0310, bufs_b[1], 4, 2, 1'b1, 1'b1);
      ring_slot[5] = 0;
      irq_mark = irq_events[5];
      ch_write(5, `RDN_DMA_CH_RING, 32'h0300);
      ch_write(5, `RDN_DMA_CH_CTRL, ctrl_word(`RDN_DMA_KIND_TX, 1, 1'b0, 2));
      do begin
        @(negedge clk);
        waited++;
      end while (!(m_ep_valid[1] && !m_ep_ready[1] && snk_pos[1] == 1) && waited < 20000);
      if (waited >= 20000) begin errors++; $error("sink 1 never seen in the middle of a frame"); end
      snk_closed[1] = 1'b1;

      // the closed sink must not hold the other channels
      for (int i = 0; i < 16; i++) dmem_put32(32'h3000 + i * 4, 32'h0C1D_0000 + i);
      put_desc(32'h0680, 32'h3000, 1, 16, 1'b0, 1'b1, 32'hB400);
      put_desc(32'h0690, 0, 1, 1, 1'b0, 1'b0);
      do ch_read(12, `RDN_DMA_CH_CTRL, value); while (value[`RDN_DMA_CTRL_RESET]);
      ch_write(12, `RDN_DMA_CH_RING, 32'h0680);
      ch_write(12, `RDN_DMA_CH_CTRL, ctrl_word(`RDN_DMA_KIND_M2M, 0, 1'b0, 16));
      waited = 0;
      while ((dmem_word32(32'h0684) & 32'h8000_0000) && waited < 5000) begin
        @(posedge clk);
        waited++;
      end
      if (dmem_word32(32'h0684) & 32'h8000_0000)
        begin errors++; $error("copy channel 12 stalled behind the closed sink 1 for %0d cycles", waited); end
      repeat (2000) @(posedge clk);
      if (m_ep_valid[1] || snk_closed_offers != 0)
        begin errors++; $error("offer to the closed sink 1 kept (%0d cycles)", snk_closed_offers); end
      snk_closed[1] = 1'b0;

      tx_ring_run(5, 1, 32'h0300, bufs_b, 4, 2, 1'b0, 3, 0, dropped_rep);
      ch_read(5, `RDN_DMA_CH_STATUS, value);
      if (snk_gaps[1] - gap_mark != 1 || dropped_rep < 1 || !value[`RDN_DMA_ST_SLIP] ||
          irq_events[5] == irq_mark)
        begin errors++; $error("closed sink: %0d frames missing at the sink, %0d reported, status 0x%08h",
                               snk_gaps[1] - gap_mark, dropped_rep, value); end
      if (err_log_synd.size() != err_mark)
        begin errors++; $error("closed sink: %0d error events logged", err_log_synd.size() - err_mark); end
      $display("%0t closed sink: %0d frame dropped, %0d reported in SUBST", $time, snk_gaps[1] - gap_mark,
               dropped_rep);
      ch_write(5, `RDN_DMA_CH_CTRL, 32'h2);
      ch_write(12, `RDN_DMA_CH_CTRL, 32'h2);
    end

    // ------------------------------------------------------------------------
    // rings of one descriptor: RX, TX and copy
    // ------------------------------------------------------------------------
    begin
      automatic int lengths[3] = '{1, 2, 5};
      foreach (lengths[k]) ring_one_rx(4, 4, 32'h5000, 32'h5100, lengths[k], 2);
      foreach (lengths[k]) ring_one_tx(6, 5, 32'h5010, 32'h5200, lengths[k], 2);
      foreach (lengths[k])
        ring_one_copy(10, 32'h5020, lengths[k] == 2 ? 32'hC000 : 32'h5400, lengths[k] == 2 ? 32'h5600 : 32'hC000,
                      lengths[k], 4, lengths[k] == 2);
    end

    // ------------------------------------------------------------------------
    // ENABLE cleared and set again while the channel holds a descriptor
    // ------------------------------------------------------------------------
    for (int n = 3; n <= 5; n++)
      foreach (restart_kinds[k]) restart_case(restart_kinds[k], RESTART_HELD, n);
    for (int mode = RESTART_READ; mode <= RESTART_PORT; mode++)
      foreach (restart_kinds[k]) restart_case(restart_kinds[k], mode, 3 + (mode + k) % 3);
    restart_case(`RDN_DMA_KIND_RX, RESTART_FRAME, 4);
    restart_case(`RDN_DMA_KIND_M2M, RESTART_FRAME, 5);
    enable_in_reset(10);

    if (found_data != err_events[`RDN_DMA_SYND_DATA] || found_axi != err_events[`RDN_DMA_SYND_AXI])
      begin errors++; $error("data errors found %0d, logged %0d; AXI errors found %0d, logged %0d", found_data,
                             err_events[`RDN_DMA_SYND_DATA], found_axi, err_events[`RDN_DMA_SYND_AXI]); end

    $display("AXI outstanding peak %0d, error events data %0d axi %0d", axi_max_outstanding,
             err_events[`RDN_DMA_SYND_DATA], err_events[`RDN_DMA_SYND_AXI]);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
