// =============================================================================
// tb_system_enable.svh : DMA ENABLE cleared and set while a descriptor is held
// =============================================================================

  // ===========================================================================
  // Channels, rings and ports
  // ===========================================================================
  localparam int          KIND_RX      = 0;
  localparam int          KIND_TX      = 1;
  localparam int          KIND_COPY    = 2;
  localparam int          KINDS        = 3;
  localparam int          TRIALS       = 6;
  localparam int          MAX_FRAMES   = 8;
  localparam int          BUF_WORDS    = 64;
  localparam int          EN_RX_PORT   = 2;
  localparam int          EN_TX_PORT   = 3;
  localparam logic [31:0] EN_RING_BASE = 32'h0000_5000;
  localparam logic [31:0] EN_BUF_BASE  = 32'h0000_6000;
  localparam logic [31:0] EN_DST_BASE  = 32'h1000_6000;
  localparam logic [31:0] SPARE_CH     = 15;

  int seed;

  function automatic int en_channel(input int kind);
    return 8 + kind;
  endfunction

  function automatic string en_name(input int kind);
    return kind == KIND_RX ? "RX" : kind == KIND_TX ? "TX" : "copy";
  endfunction

  function automatic logic [31:0] en_desc(input int kind, input int index);
    return EN_RING_BASE + 32'h40 * kind + 16 * index;
  endfunction

  function automatic logic [31:0] en_buf(input int kind, input int index);
    return EN_BUF_BASE + 32'h400 * kind + 32'h100 * index;
  endfunction

  function automatic logic [31:0] en_dst(input int index);
    return EN_DST_BASE + 32'h100 * index;
  endfunction

  // samples the port model sends in slot s of frame f
  function automatic logic [31:0] en_rx_sample(input int unsigned frame, input int slot);
    return {4'hA, 4'(slot), 8'h5E, 16'(frame)};
  endfunction

  function automatic logic [31:0] en_marker(input int kind, input int trial, input int index, input int word);
    return {4'hE, 4'(kind), 8'(trial), 4'(index), 12'(word)};
  endfunction

  // ===========================================================================
  // Trial state, shared by the monitors and the software of each kind
  // ===========================================================================
  bit          trial_on[KINDS];
  int          trial_no[KINDS];
  int          samples[KINDS];
  int          len[KINDS][3];
  bit          sw_owns[KINDS][3];
  logic [31:0] sw_word1[KINDS][3];
  logic [31:0] buf_model[KINDS][3][BUF_WORDS];
  bit          status_seen[KINDS][3];
  logic [31:0] status_value[KINDS][3];

  // frames seen on the DMA port: first access cycles in order, and the
  // bits of each frame touched so far
  longint      frame_starts[KINDS][$];
  int unsigned frames_done[KINDS];
  bit [15:0]   touched[KINDS][3][MAX_FRAMES];
  longint      first_access[KINDS][3][MAX_FRAMES];
  logic [31:0] rx_written[3][BUF_WORDS];
  int unsigned last_pre_frame;
  bit          last_pre_valid;

  // fall and rise of ENABLE, and the frames the channel moved after the rise
  longint      t_fall[KINDS];
  longint      t_rise[KINDS];
  bit          fall_done[KINDS];
  bit          rise_done[KINDS];
  int          post_frames[KINDS];
  int          post_index[KINDS];
  int          post_frame[KINDS];
  int          post_per_desc[KINDS][3];
  int          straddling[KINDS];
  int          held_writebacks[KINDS];
  int          last_started[KINDS];
  int          held_first[KINDS];
  int          held_second[KINDS];
  int          last_started_fall[KINDS];
  int unsigned reads_per_buf[KINDS][3];
  int unsigned post_reads[KINDS][3];
  int unsigned faults_seen[KINDS];

  // frames before the rise follow the ring from descriptor 0
  int          pre_index[KINDS];
  int          pre_frame[KINDS];

  // the first read of CH_RING after the rise, and whether the descriptor
  // there was owned then; BUSY read 0 with ENABLE clear
  bit          ring_fetched[KINDS];
  bit          ring_owned[KINDS];
  bit          quiet[KINDS];

  function automatic void fault(input int kind, input string text);
    // the first faults of a trial are printed, the rest only counted
    if (faults_seen[kind] < 12) begin
      fail($sformatf("%s trial %0d: %s", en_name(kind), trial_no[kind], text));
    end else begin
      test_failed = 1;
      fail_count++;
    end
    faults_seen[kind]++;
  endfunction

  // ===========================================================================
  // Fate of the descriptor held when ENABLE falls
  // ===========================================================================
  // Clearing ENABLE keeps the descriptors, and setting it again gives up
  // the held one without a write-back (Audio DMA, Channel operation). A
  // write-back between the fall and the first frame after the rise is
  // therefore taken only from the descriptor whose last frame was issued
  // before the fall, once, at its own address with its own word 1, which
  // the caller has compared. Whether it comes depends on that job having
  // retired before the rise, and the fetch at CH_RING then finds
  // descriptor 0 owned or not. The held descriptor keeps OWN and its
  // status, which the long form reads back once BUSY reads 0.
  function automatic void held_fate(input int kind, input int index, input logic [31:0] word1,
                                    input logic [31:0] status);
    held_writebacks[kind]++;
    if (last_started_fall[kind] >= 0 || index != held_first[kind] || held_writebacks[kind] > 1) begin
      fault(kind, $sformatf("descriptor %0d written back (%08h, status %08h) between the fall and the first frame \
after the rise; the channel held descriptor %0d", index, word1, status, held_second[kind]));
    end
    $display("tb_system_enable: %s trial %0d: descriptor %0d written back %0d cycles after the fall, word 1 %08h, \
status %08h", en_name(kind), trial_no[kind], index, cycle - t_fall[kind], word1, status);
  endfunction

  // the last frame of a descriptor, issued before the fall, reached the
  // memory after it
  function automatic void note_final(input int kind, input int index);
    last_started_fall[kind] = -1 - index;
    held_first[kind]        = index;
    held_second[kind]       = (index + 1) % 3;
  endfunction

  task automatic check_held(input int kind, input string what);
    logic [31:0] word1;
    logic [31:0] status;
    int          index;
    index = held_second[kind];
    dmem_read(en_desc(kind, index) + 4, word1);
    dmem_read(en_desc(kind, index) + 12, status);
    check(word1 === sw_word1[kind][index] && status === 32'h0,
          $sformatf("%s: held descriptor %0d reads word 1 %08h and status %08h after the fall, armed as %08h with \
status 0", what, index, word1, status, sw_word1[kind][index]));
  endtask

  // ===========================================================================
  // DMA port monitor
  // ===========================================================================
  // frames the TX and copy channels delivered, in order: buffer index,
  // frame and the round of the buffer contents
  typedef struct {
    int index;
    int frame;
    int round;
  } en_item_t;

  en_item_t    delivered[KINDS][$];
  int unsigned reads_seen[KINDS];
  int          buf_round[KINDS][3];

  // the first strobed word of each copy burst names its source frame; no
  // other unit writes to system memory in this test
  bit          w_first = 1;

  always @(posedge clk) if (on && rst_n) begin
    if (m_axi_wvalid === 1'b1 && m_axi_wready === 1'b1) begin
      if (w_first) begin
        int lane;
        lane = -1;
        for (int l = 3; l >= 0; l--) if (m_axi_wstrb[4*l+:4] != 0) lane = l;
        if (lane >= 0 && trial_on[KIND_COPY]) begin
          en_item_t    item;
          logic [31:0] word;
          word       = m_axi_wdata[32*lane+:32];
          item.round = word[23:16];
          item.index = word[15:12];
          item.frame = word[11:0] / samples[KIND_COPY];
          if (word[31:24] != {4'hE, 4'(KIND_COPY)}) begin
            fault(KIND_COPY, $sformatf("copy burst starts with %08h, no source buffer holds it", word));
          end
          delivered[KIND_COPY].push_back(item);
        end
      end
      w_first = m_axi_wlast === 1'b1;
    end
  end

  function automatic void frame_complete(input int kind, input int index, input int frame);
    longint first;
    bit     post;
    first = first_access[kind][index][frame];
    frames_done[kind]++;

    // A job issued before the fall ends in its old buffer, also after the
    // rise, and the first job after the rise waits for it.
    post = rise_done[kind] && first > t_rise[kind];
    if (post && straddling[kind] == 0 && post_frames[kind] == 0 && index == pre_index[kind] &&
        frame == pre_frame[kind] && !(index == post_index[kind] && frame == post_frame[kind])) begin
      post = 0;
    end
    if (!post) begin
      if (index != pre_index[kind] || frame != pre_frame[kind]) begin
        fault(kind, $sformatf("before the rise the channel moved frame %0d of descriptor %0d where frame %0d of \
descriptor %0d was due", frame, index, pre_frame[kind], pre_index[kind]));
      end
      pre_frame[kind] = frame + 1;
      pre_index[kind] = index;
      if (pre_frame[kind] >= len[kind][index]) begin
        pre_frame[kind] = 0;
        pre_index[kind] = (index + 1) % 3;
      end
      if (kind == KIND_RX) begin
        last_pre_frame = rx_written[index][frame * samples[kind]][15:0];
        last_pre_valid = 1;
      end
    end

    // after the rise: descriptor 0 first, then 1 and 2, each frame in turn
    if (post) begin
      if (index != post_index[kind] || frame != post_frame[kind]) begin
        fault(kind, $sformatf("after the rise the channel moved frame %0d of descriptor %0d where frame %0d of \
descriptor %0d was due", frame, index, post_frame[kind], post_index[kind]));
      end
      post_frames[kind]++;
      post_per_desc[kind][index]++;
      post_frame[kind] = frame + 1;
      post_index[kind] = index;
      if (post_frame[kind] >= len[kind][index]) begin
        post_frame[kind] = 0;
        post_index[kind] = (index + 1) % 3;
      end
    end else if (fall_done[kind] && first > t_fall[kind]) begin
      // a job issued before the fall may touch the memory after it
      straddling[kind]++;
      if (frame == len[kind][index] - 1) note_final(kind, index);
      if (straddling[kind] > 1) begin
        fault(kind, $sformatf("frame %0d of descriptor %0d moved while ENABLE was low", frame, index));
      end
    end
  endfunction

  function automatic void descriptor_write(input int kind, input int index, input int word, input logic [31:0] value);
    if (word != 1 && word != 3) begin
      fault(kind, $sformatf("DMA wrote word %0d of descriptor %0d (%08h)", word, index, value));
      return;
    end
    if (!sw_owns[kind][index]) begin
      fault(kind, $sformatf("DMA wrote word %0d = %08h of descriptor %0d, which software holds", word, value, index));
    end
    if (word == 3) begin
      status_seen[kind][index]  = 1;
      status_value[kind][index] = value;
      return;
    end
    if (value[`RDN_DMA_DESC_OWN]) begin
      fault(kind, $sformatf("DMA wrote word 1 = %08h of descriptor %0d with OWN set", value, index));
      return;
    end
    if (!status_seen[kind][index]) fault(kind, $sformatf("descriptor %0d: word 1 written before word 3", index));
    if (value !== (sw_word1[kind][index] & ~(32'h1 << `RDN_DMA_DESC_OWN))) begin
      fault(kind, $sformatf("descriptor %0d at %08h completed with word 1 %08h, its own is %08h (status %08h)", index,
                            en_desc(kind, index), value, sw_word1[kind][index] & ~(32'h1 << `RDN_DMA_DESC_OWN),
                            status_value[kind][index]));
    end
    sw_owns[kind][index]     = 0;
    status_seen[kind][index] = 0;

    if (fall_done[kind] && post_frames[kind] == 0) begin
      held_fate(kind, index, value, status_value[kind][index]);
    end else if (rise_done[kind] && kind == KIND_RX) begin
      if (post_per_desc[kind][index] != len[kind][index]) begin
        fault(kind, $sformatf("descriptor %0d completed after %0d of its %0d frames since the rise", index,
                              post_per_desc[kind][index], len[kind][index]));
      end
    end else if (rise_done[kind]) begin
      if (post_reads[kind][index] < len[kind][index] * samples[kind]) begin
        fault(kind, $sformatf("descriptor %0d completed after %0d of its %0d sample reads since the rise", index,
                              post_reads[kind][index], len[kind][index] * samples[kind]));
      end
    end
  endfunction

  function automatic void buffer_access(input int kind, input int index, input int word, input bit write,
                                        input logic [31:0] value);
    int frame;
    int position;
    if (write != (kind == KIND_RX)) begin
      fault(kind, $sformatf("DMA %s buffer %0d word %0d", write ? "wrote" : "read", index, word));
      return;
    end
    if (!sw_owns[kind][index]) begin
      fault(kind, $sformatf("DMA %s buffer %0d word %0d while software holds descriptor %0d", write ? "wrote" : "read",
                            index, word, index));
    end
    // a read returns 64 bits, so only the number of reads tells the frame
    if (!write) begin
      if (reads_seen[kind] % samples[kind] == 0) frame_starts[kind].push_back(cycle);
      reads_seen[kind]++;
      reads_per_buf[kind][index]++;
      last_started[kind] = reads_per_buf[kind][index] > (len[kind][index] - 1) * samples[kind] ? -1 - index : index;
      if (fall_done[kind] && !rise_done[kind] && last_started[kind] < 0) note_final(kind, index);
      if (rise_done[kind] && cycle > t_rise[kind]) begin
        post_frames[kind]++;
        post_reads[kind][index]++;
      end
      return;
    end
    frame    = word / samples[kind];
    position = word % samples[kind];
    if (frame >= len[kind][index]) begin
      fault(kind, $sformatf("DMA %s buffer %0d word %0d, beyond LEN %0d", write ? "wrote" : "read", index, word,
                            len[kind][index]));
      return;
    end
    if (touched[kind][index][frame] == 0) begin
      first_access[kind][index][frame] = cycle;
      frame_starts[kind].push_back(cycle);
      last_started[kind] = frame == len[kind][index] - 1 ? -1 - index : index;
    end
    touched[kind][index][frame][position] = 1'b1;
    if (write) rx_written[index][word] = value;
    if (touched[kind][index][frame] == 16'((1 << samples[kind]) - 1)) begin
      touched[kind][index][frame] = 0;
      frame_complete(kind, index, frame);
    end
  endfunction

  function automatic void port_access(input logic [31:0] addr, input bit write, input logic [31:0] value);
    for (int kind = 0; kind < KINDS; kind++) begin
      if (write && quiet[kind] && ((addr >= en_desc(kind, 0) && addr < en_desc(kind, 3)) ||
                                   (addr >= en_buf(kind, 0) && addr < en_buf(kind, 2) + 4 * BUF_WORDS))) begin
        fault(kind, $sformatf("DMA wrote %08h = %08h after BUSY read 0 with ENABLE clear", addr, value));
      end
      if (!write && trial_on[kind] && rise_done[kind] && !ring_fetched[kind] && cycle > t_rise[kind] &&
          addr >= en_desc(kind, 0) && addr < en_desc(kind, 1)) begin
        ring_fetched[kind] = 1;
        ring_owned[kind]   = sw_owns[kind][0];
      end
      if (addr >= en_desc(kind, 0) && addr < en_desc(kind, 3)) begin
        if (write) begin
          if (!trial_on[kind]) fault(kind, $sformatf("DMA wrote descriptor word %08h between trials", addr));
          else descriptor_write(kind, (addr - en_desc(kind, 0)) / 16, addr[3:2], value);
        end
      end
      for (int index = 0; index < 3; index++) begin
        if (addr >= en_buf(kind, index) && addr < en_buf(kind, index) + 4 * BUF_WORDS) begin
          if (!trial_on[kind]) fault(kind, $sformatf("DMA used buffer word %08h between trials", addr));
          else buffer_access(kind, index, (addr - en_buf(kind, index)) / 4, write, value);
        end
      end
    end
  endfunction

  always @(posedge clk) if (on && rst_n) begin
    if (dma_req_valid === 1'b1 && dma_req_ready === 1'b1) begin
      for (int half = 0; half < 2; half++) begin
        bit active;
        active = dma_req_write === 1'b1 ? dma_req_mask[4*half+:4] != 0 :
                                          dma_req_mask == 0 || dma_req_mask[4*half+:4] != 0;
        // a read is one request, seen on its lower half
        if (active && (dma_req_write === 1'b1 || half == 0 || dma_req_mask == 8'hF0)) begin
          port_access({14'h0, dma_req_addr, 3'b000} + 4 * half, dma_req_write === 1'b1, dma_req_wdata[32*half+:32]);
        end
      end
    end
  end

  // ===========================================================================
  // Serial side of the two master ports
  // ===========================================================================
  // The RX port receives numbered frames on SDIN. With FS_DELAY 0 the port
  // drives FSYNC high through bit 0 of slot 0, launched on the falling edge
  // of BCLK together with the first data bit, so the model looks just after
  // that edge.
  int          rx_slots;
  int unsigned rx_frame_count;
  int          rx_bit;
  logic        sdin_drive;

  initial sdin_drive = 1'b0;
  initial if (on) force tdm_sdin[EN_RX_PORT] = sdin_drive;

  always @(negedge tdm_bclk_o[EN_RX_PORT]) if (on) begin
    logic [31:0] word;
    #1000;
    if (tdm_fsync_o[EN_RX_PORT] === 1'b1) begin
      rx_bit = 0;
      rx_frame_count++;
    end else begin
      rx_bit++;
    end
    if (rx_bit < 32 * rx_slots) begin
      word       = en_rx_sample(rx_frame_count, rx_bit / 32);
      sdin_drive = word[31-rx_bit%32];
    end else begin
      sdin_drive = 1'b0;
    end
  end

  // The TX port's SDOUT is captured on the rising edge, where FSYNC marks
  // bit 0. A frame whose enabled slots were all driven is compared with the
  // frames the channel read, in order; a frame of zeros is an underrun.
  int          tx_slots;
  int          tx_bit;
  logic [31:0] tx_words[4];
  int          tx_driven;
  int unsigned tx_sent_frames;
  int unsigned tx_sent_silent;
  int unsigned tx_sent_undriven;

  always @(posedge tdm_bclk_o[EN_TX_PORT]) if (on) begin
    if (tdm_fsync_o[EN_TX_PORT] === 1'b1) begin
      tx_bit    = 0;
      tx_driven = 0;
    end else begin
      tx_bit++;
    end
    if (tx_bit < 32 * tx_slots) begin
      tx_words[tx_bit/32] = {tx_words[tx_bit/32][30:0], tdm_sdout[EN_TX_PORT] === 1'b1};
      if (tdm_sdout_oe[EN_TX_PORT] === 1'b1) tx_driven++;
      if (tx_bit == 32 * tx_slots - 1) begin
        if (tx_driven != 32 * tx_slots) begin
          tx_sent_undriven++;
        end else begin
          bit zero;
          zero = 1;
          for (int s = 0; s < tx_slots; s++) if (tx_words[s] != 0) zero = 0;
          if (zero) begin
            tx_sent_silent++;
          end else begin
            en_item_t item;
            logic [31:0] head;
            head       = tx_words[0];
            item.round = head[23:16];
            item.index = head[15:12];
            item.frame = head[11:0] / tx_slots;
            if (head[31:24] != {4'hE, 4'(KIND_TX)}) begin
              fault(KIND_TX, $sformatf("SDOUT sent %08h, no buffer holds it", head));
            end
            for (int s = 1; s < tx_slots; s++) begin
              if (tx_words[s] !== head + s) begin
                fault(KIND_TX, $sformatf("SDOUT slot %0d sent %08h after %08h in slot 0", s, tx_words[s], head));
              end
            end
            delivered[KIND_TX].push_back(item);
            tx_sent_frames++;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Port set-up: master, 32-bit slots, one direction
  // ===========================================================================
  // frames of about 900 to 1,900 core cycles
  function automatic int port_div(input int slots);
    return slots == 1 ? 1 : 0;
  endfunction

  function automatic int frame_cycles(input int slots);
    return (slots * 32 * 2 * (port_div(slots) + 1) * 2 * MCLK_HALF_PS) / (2 * CLK_HALF_PS) + 1;
  endfunction

  task automatic setup_port(input int port, input int slots, input bit rx);
    logic [31:0] format;
    format = 32'h1 | (32'(slots - 1) << 6) | (32'(`RDN_TDM_SLOT_W32) << 10) | (32'(slots - 1) << 12) |
             (32'(slots - 1) << 16);
    apb_write(tdm_reg(port, `RDN_TDM_CTRL), 32'h1);
    wait_serial_reset(port);
    if (rx) rx_slots = slots;
    else tx_slots = slots;
    apb_write(tdm_reg(port, `RDN_TDM_CFG), format);
    apb_write(tdm_reg(port, `RDN_TDM_DIV), 32'(port_div(slots)));
    apb_write(tdm_reg(port, `RDN_TDM_RX_EN), rx ? 32'((1 << slots) - 1) : 32'h0);
    apb_write(tdm_reg(port, `RDN_TDM_TX_EN), rx ? 32'h0 : 32'((1 << slots) - 1));
    apb_write(tdm_reg(port, `RDN_TDM_RX_MAP0), 32'h7654_3210);
    apb_write(tdm_reg(port, `RDN_TDM_TX_MAP0), 32'h7654_3210);
  endtask

  // ===========================================================================
  // Software
  // ===========================================================================
  function automatic logic [31:0] ctrl_word(input int kind, input bit enable);
    logic [1:0] code;
    int         endpoint;
    code     = kind == KIND_RX ? `RDN_DMA_KIND_RX : kind == KIND_TX ? `RDN_DMA_KIND_TX : `RDN_DMA_KIND_M2M;
    endpoint = kind == KIND_RX ? EN_RX_PORT : kind == KIND_TX ? EN_TX_PORT : 0;
    return 32'(enable) | (32'(code) << 2) | (32'(endpoint) << 4) | (32'(samples[kind] - 1) << 8);
  endfunction

  // buffer contents: markers for RX, frames to send or copy otherwise
  task automatic fill_buffer(input int kind, input int index, input int round);
    for (int w = 0; w < len[kind][index] * samples[kind]; w++) begin
      buf_model[kind][index][w] = en_marker(kind, 2 * trial_no[kind] + round, index, w);
      buf_round[kind][index]    = 2 * trial_no[kind] + round;
      dmem_write(en_buf(kind, index) + 4 * w, buf_model[kind][index][w]);
    end
  endtask

  // words 0, 2 and 3 first, OWN last
  task automatic arm_desc(input int kind, input int index);
    logic [31:0] word1;
    word1 = 32'(len[kind][index]) | (32'(samples[kind] - 1) << 16) | (32'h1 << `RDN_DMA_DESC_OWN);
    if (index == 1) word1 |= 32'h1 << `RDN_DMA_DESC_IRQ;
    if (index == 2) word1 |= 32'h1 << `RDN_DMA_DESC_WRAP;
    dmem_write(en_desc(kind, index), en_buf(kind, index));
    dmem_write(en_desc(kind, index) + 8, kind == KIND_COPY ? en_dst(index) : 32'h0);
    dmem_write(en_desc(kind, index) + 12, 32'h0);
    sw_word1[kind][index]    = word1;
    status_seen[kind][index] = 0;
    sw_owns[kind][index]     = 1;
    dmem_write(en_desc(kind, index) + 4, word1);
  endtask

  task automatic channel_reset(input int kind);
    logic [31:0] value;
    int          tries;
    apb_write(dma_reg(en_channel(kind), `RDN_DMA_CH_CTRL), 32'h1 << `RDN_DMA_CTRL_RESET);
    tries = 0;
    do begin
      wait_cycles(16);
      apb_read(dma_reg(en_channel(kind), `RDN_DMA_CH_CTRL), value);
      tries++;
    end while (value[`RDN_DMA_CTRL_RESET] && tries < 400);
    if (value[`RDN_DMA_CTRL_RESET]) fault(kind, "channel reset never completed");
  endtask

  task automatic wait_frames(input int kind, input int count);
    if (kind == KIND_COPY) wait_cycles(300 * count);
    else wait_cycles(count * frame_cycles(samples[kind]));
  endtask

  // software that cleared ENABLE waits for BUSY to read 0
  task automatic wait_quiet(input int kind, input string what);
    logic [31:0] value;
    int          polls;
    polls = 0;
    do begin
      apb_read(dma_reg(en_channel(kind), `RDN_DMA_CH_STATUS), value);
      polls++;
    end while (value[`RDN_DMA_ST_BUSY] && polls < 1000);
    if (value[`RDN_DMA_ST_BUSY]) fault(kind, $sformatf("%s: BUSY still 1 after %0d reads with ENABLE clear", what,
                                                      polls));
    else quiet[kind] = 1;
  endtask

  task automatic wait_owned_clear(input int kind, input int index, input int limit, output bit cleared);
    logic [31:0] value;
    int          waited;
    waited = 0;
    do begin
      wait_cycles(250);
      waited += 250;
      dmem_read(en_desc(kind, index) + 4, value);
    end while (value[`RDN_DMA_DESC_OWN] && waited < limit);
    cleared = !value[`RDN_DMA_DESC_OWN];
  endtask

  // ===========================================================================
  // One trial
  // ===========================================================================
  // Descriptor 0 completes, then ENABLE falls `delay` cycles after the first
  // access of frame `held` of descriptor 1 (held = 0: after the last frame
  // of descriptor 0). In the long form software waits two to four frames
  // and then until BUSY reads 0, writes markers into all three buffers and
  // every descriptor again, and sets ENABLE. In the short form ENABLE
  // rises a few cycles after the fall, so that it meets a job, descriptor
  // read or write-back in flight, and software arms descriptor 0 again
  // when the fetch at CH_RING found it given back.
  int unsigned fall_offsets[KINDS][$];
  int          apb_latency;

  task automatic run_trial(input int kind, input int trial, input int slots, input int n, input int held,
                           input int delay, input bit short_form, input int rise_gap);
    int          channel;
    int          trigger;
    longint      start;
    logic [31:0] value;
    logic [31:0] desc_at_fall;
    bit          cleared;
    int unsigned ovf_before;
    int unsigned ovf_after;
    string       what;

    channel = en_channel(kind);
    trial_no[kind]    = trial;
    faults_seen[kind] = 0;
    samples[kind]  = slots;
    what = $sformatf("%s trial %0d (%0d samples, n %0d, held %0d, delay %0d", en_name(kind), trial, slots, n, held,
                     delay);
    if (short_form) what = {what, $sformatf(", short form, rise %0d cycles on)", rise_gap)};
    else what = {what, ", long form)"};
    $display("tb_system_enable: %s", what);

    // fresh channel, port and ring
    channel_reset(kind);
    if (kind != KIND_COPY) setup_port(kind == KIND_RX ? EN_RX_PORT : EN_TX_PORT, slots, kind == KIND_RX);
    for (int i = 0; i < 3; i++) begin
      len[kind][i]           = n + i;
      reads_per_buf[kind][i] = 0;
      post_reads[kind][i]    = 0;
      post_per_desc[kind][i] = 0;
      for (int f = 0; f < MAX_FRAMES; f++) touched[kind][i][f] = 0;
    end
    frame_starts[kind].delete();
    frames_done[kind]     = 0;
    fall_done[kind]       = 0;
    rise_done[kind]       = 0;
    post_frames[kind]     = 0;
    post_index[kind]      = 0;
    post_frame[kind]      = 0;
    straddling[kind]      = 0;
    pre_index[kind]       = 0;
    pre_frame[kind]       = 0;
    ring_fetched[kind]    = 0;
    ring_owned[kind]      = 0;
    quiet[kind]           = 0;
    held_writebacks[kind] = 0;
    last_started[kind]    = 0;
    last_pre_valid        = kind == KIND_RX ? 0 : last_pre_valid;
    delivered[kind].delete();
    reads_seen[kind] = 0;
    trial_on[kind] = 1;
    for (int i = 0; i < 3; i++) begin
      fill_buffer(kind, i, 0);
      arm_desc(kind, i);
    end
    // the port reset has cleared OVF_CNT
    ovf_before = 0;

    apb_write(dma_reg(channel, `RDN_DMA_CH_RING), en_desc(kind, 0));
    apb_write(dma_reg(channel, `RDN_DMA_CH_CTRL), ctrl_word(kind, 1));
    if (kind != KIND_COPY) leave_port_reset(kind == KIND_RX ? EN_RX_PORT : EN_TX_PORT);

    // fall of ENABLE: the trigger is the first access of the last frame of
    // descriptor 0 (held 0) or of frame held of descriptor 1
    // A copy channel moves a frame every few tens of cycles, so it holds
    // the bus from its start to the fall.
    trigger = n + held - 1;
    start   = cycle;
    if (kind == KIND_COPY) apb_reserve();
    while (frame_starts[kind].size() < trigger + 1 && cycle < start + 40 * frame_cycles(4)) @(posedge clk);
    if (frame_starts[kind].size() < trigger + 1) begin
      fault(kind, $sformatf("only %0d frames moved before the fall", frame_starts[kind].size()));
      if (kind == KIND_COPY) apb_busy = 0;
      trial_on[kind] = 0;
      return;
    end
    if (kind == KIND_COPY) begin
      apb_write_at(dma_reg(channel, `RDN_DMA_CH_CTRL), ctrl_word(kind, 0), frame_starts[kind][trigger] + delay +
                   apb_latency, apb_latency);
    end else begin
      while (cycle < frame_starts[kind][trigger] + delay) @(posedge clk);
      apb_write(dma_reg(channel, `RDN_DMA_CH_CTRL), ctrl_word(kind, 0));
    end
    t_fall[kind]      = last_ready_cycle;
    held_first[kind]  = last_started[kind] < 0 ? -1 - last_started[kind] : last_started[kind];
    held_second[kind] = last_started[kind] < 0 ? (-last_started[kind]) % 3 : last_started[kind];
    last_started_fall[kind] = last_started[kind];
    fall_done[kind]   = 1;
    fall_offsets[kind].push_back(int'(t_fall[kind] - frame_starts[kind][trigger]));
    if (frame_starts[kind].size() > 2 * n + 1) begin
      fault(kind, $sformatf("ENABLE fell only after %0d frames had started, descriptor 1 was already done",
                            frame_starts[kind].size()));
    end

    if (!short_form) begin
      apb_read(dma_reg(channel, `RDN_DMA_CH_DESC), desc_at_fall);
      $display("tb_system_enable: %s: ENABLE low %0d cycles after the trigger, CH_DESC %08h, %0d frames started",
               what, t_fall[kind] - frame_starts[kind][trigger], desc_at_fall, frame_starts[kind].size());
      wait_frames(kind, $urandom_range(2, 4));
      wait_quiet(kind, what);
      check_held(kind, what);

      // software takes the whole ring back and writes it again
      for (int i = 0; i < 3; i++) sw_owns[kind][i] = 0;
      for (int i = 0; i < 3; i++) fill_buffer(kind, i, 1);
      for (int i = 0; i < 3; i++) arm_desc(kind, i);
      apb_write(dma_reg(channel, `RDN_DMA_CH_CTRL), ctrl_word(kind, 1));
      quiet[kind]     = 0;
      t_rise[kind]    = last_ready_cycle;
      rise_done[kind] = 1;
    end else begin
      wait_cycles(rise_gap);
      apb_write(dma_reg(channel, `RDN_DMA_CH_CTRL), ctrl_word(kind, 1));
      t_rise[kind]    = last_ready_cycle;
      rise_done[kind] = 1;
      $display("tb_system_enable: %s: ENABLE low %0d cycles after the trigger, high again %0d cycles later", what,
               t_fall[kind] - frame_starts[kind][trigger], t_rise[kind] - t_fall[kind]);

      // When the fetch at CH_RING found descriptor 0 given back, every
      // descriptor that completed before the rise is armed again, in ring
      // order. A copy channel that found it not owned waits for the next
      // rise of ENABLE.
      start = cycle;
      while (!ring_fetched[kind] && cycle < start + 4000) @(posedge clk);
      if (!ring_fetched[kind]) begin
        fault(kind, "no read of the descriptor at CH_RING within 4,000 cycles of the rise");
      end else if (!ring_owned[kind]) begin
        $display("tb_system_enable: %s: descriptor 0 not owned at the fetch after the rise, completed ones armed again",
                 what);
        if (kind == KIND_COPY) begin
          apb_write(dma_reg(channel, `RDN_DMA_CH_CTRL), ctrl_word(kind, 0));
          wait_quiet(kind, what);
        end
        for (int i = 0; i < 3; i++) begin
          if (!sw_owns[kind][i]) begin
            fill_buffer(kind, i, 1);
            arm_desc(kind, i);
          end
        end
        if (kind == KIND_COPY) begin
          apb_write(dma_reg(channel, `RDN_DMA_CH_CTRL), ctrl_word(kind, 1));
          quiet[kind]  = 0;
          t_rise[kind] = last_ready_cycle;
        end
      end else begin
        $display("tb_system_enable: %s: descriptor 0 owned at the fetch after the rise", what);
      end
    end

    // the ring runs once more
    wait_owned_clear(kind, 2, (4 * n + 16) * (kind == KIND_COPY ? 300 : frame_cycles(slots)), cleared);
    if (!cleared) fault(kind, $sformatf("descriptor 2 never completed after the rise, %0d frames moved since",
                                        post_frames[kind]));
    apb_write(dma_reg(channel, `RDN_DMA_CH_CTRL), ctrl_word(kind, 0));
    if (kind == KIND_TX) begin
      int waited;
      waited = 0;
      while (!stream_ended(kind) && waited < 10 * frame_cycles(slots)) begin
        @(posedge clk);
        waited++;
      end
    end else begin
      wait_cycles(200);
    end
    check_ring(kind, what, short_form);
    check_moved(kind, what);
    if (kind != KIND_RX) check_stream(kind, what);
    if (kind == KIND_RX) begin
      apb_read(tdm_reg(EN_RX_PORT, `RDN_TDM_OVF_CNT), value);
      ovf_after = value;
      check_rx_frames(what, ovf_after - ovf_before);
    end
    trial_on[kind] = 0;
    $display("tb_system_enable: %s: %0d %s after the rise, %0d write-backs between the fall and them", what,
             post_frames[kind], kind == KIND_RX ? "frames" : "reads", held_writebacks[kind]);
  endtask

  // ===========================================================================
  // Checks at the end of a trial
  // ===========================================================================
  task automatic check_ring(input int kind, input string what, input bit short_form);
    logic [31:0] value;
    bit          slipped;
    for (int i = 0; i < 3; i++) begin
      dmem_read(en_desc(kind, i), value);
      check(value === en_buf(kind, i), $sformatf("%s: descriptor %0d word 0 %08h", what, i, value));
      dmem_read(en_desc(kind, i) + 4, value);
      check(value === (sw_word1[kind][i] & ~(32'h1 << `RDN_DMA_DESC_OWN)),
            $sformatf("%s: descriptor %0d word 1 %08h, expected its own with OWN clear, %08h", what, i, value,
                      sw_word1[kind][i] & ~(32'h1 << `RDN_DMA_DESC_OWN)));
      dmem_read(en_desc(kind, i) + 8, value);
      check(value === (kind == KIND_COPY ? en_dst(i) : 32'h0), $sformatf("%s: descriptor %0d word 2 %08h", what, i,
                                                                          value));
      // only an RX or TX channel that found descriptor 0 given back
      // substitutes frames, and they are counted in descriptor 0
      slipped = short_form && i == 0 && kind != KIND_COPY && !ring_owned[kind];
      dmem_read(en_desc(kind, i) + 12, value);
      check(value[`RDN_DMA_DSTAT_DONE] && !value[`RDN_DMA_DSTAT_DATA_ERR] && !value[`RDN_DMA_DSTAT_AXI_ERR] &&
            value[`RDN_DMA_DSTAT_SLIP] == (value[`RDN_DMA_DSTAT_SUBST] != 0) &&
            (slipped || value[`RDN_DMA_DSTAT_SUBST] == 0),
            $sformatf("%s: descriptor %0d status %08h%s", what, i, value, slipped ? "" : ", SUBST 0 was due"));
      if (kind == KIND_RX) check(post_per_desc[kind][i] == len[kind][i], $sformatf("%s: descriptor %0d got %0d of its %0d frames after \
the rise", what, i, post_per_desc[kind][i], len[kind][i]));
    end
    if (kind == KIND_COPY) begin
      for (int i = 0; i < 3; i++) begin
        for (int w = 0; w < len[kind][i] * samples[kind]; w++) begin
          value = u_memory.read_word(en_dst(i) + 4 * w);
          check(value === buf_model[kind][i][w], $sformatf("%s: destination %0d word %0d %08h, source holds %08h",
                                                           what, i, w, value, buf_model[kind][i][w]));
        end
      end
    end
  endtask

  // CH_FRAMES counts every frame moved in the trial, none after the ring
  task automatic check_moved(input int kind, input string what);
    logic [31:0] value;
    int unsigned moved;
    moved = kind == KIND_RX ? frames_done[kind] : reads_seen[kind] / samples[kind];
    apb_read(dma_reg(en_channel(kind), `RDN_DMA_CH_FRAMES), value);
    check(value[15:0] == 16'(moved) && reads_seen[kind] % samples[kind] == 0,
          $sformatf("%s: CH_FRAMES %0d, %0d frames moved (%0d sample reads)", what, value[15:0], moved,
                    reads_seen[kind]));
  endtask

  // The TX and copy streams end with the ring once through from
  // descriptor 0, with the buffer contents of the last arming. Ahead of
  // that may come only the frames moved before the fall, in ring order.
  function automatic bit stream_ended(input int kind);
    int last;
    last = delivered[kind].size() - 1;
    return last >= 0 && delivered[kind][last].index == 2 && delivered[kind][last].frame == len[kind][2] - 1;
  endfunction

  function automatic bit same_item(input en_item_t a, input en_item_t b);
    return a.index == b.index && a.frame == b.frame && a.round == b.round;
  endfunction

  function automatic string item_text(input en_item_t item);
    return $sformatf("%0d.%0d/%0d", item.index, item.frame, item.round);
  endfunction

  task automatic check_stream(input int kind, input string what);
    en_item_t due[$];
    en_item_t lead_in[$];
    int       lead;
    string    seen;
    for (int i = 0; i < 3; i++) begin
      for (int f = 0; f < len[kind][i]; f++) begin
        en_item_t item;
        item.index = i;
        item.frame = f;
        item.round = buf_round[kind][i];
        due.push_back(item);
      end
    end
    for (int i = 0; i < 2; i++) begin
      for (int f = 0; f < len[kind][i]; f++) begin
        en_item_t item;
        item.index = i;
        item.frame = f;
        item.round = 2 * trial_no[kind];
        lead_in.push_back(item);
      end
    end
    seen = "";
    foreach (delivered[kind][j]) seen = {seen, " ", item_text(delivered[kind][j])};
    lead = delivered[kind].size() - due.size();
    if (lead < 0 || lead > lead_in.size()) begin
      fault(kind, $sformatf("%0d frames delivered (descriptor.frame/round):%s", delivered[kind].size(), seen));
      return;
    end
    for (int j = 0; j < lead; j++) begin
      if (!same_item(delivered[kind][j], lead_in[j])) begin
        fault(kind, $sformatf("frame %0d delivered is %s where %s was due:%s", j, item_text(delivered[kind][j]),
                              item_text(lead_in[j]), seen));
        return;
      end
    end
    for (int j = 0; j < due.size(); j++) begin
      if (!same_item(delivered[kind][lead+j], due[j])) begin
        fault(kind, $sformatf("frame %0d after the rise is %s where %s was due:%s", j,
                              item_text(delivered[kind][lead+j]), item_text(due[j]), seen));
        return;
      end
    end
    checks++;
  endtask

  // every RX buffer word read back: consecutive numbered frames from
  // descriptor 0 to 2, after the last frame moved before the fall
  task automatic check_rx_frames(input string what, input int unsigned dropped);
    logic [31:0] value;
    int unsigned expected;
    int unsigned gaps;
    bit          opening;
    opening = 1;
    gaps    = 0;
    for (int i = 0; i < 3; i++) begin
      for (int f = 0; f < len[KIND_RX][i]; f++) begin
        int unsigned frame;
        dmem_read(en_buf(KIND_RX, i) + 4 * f * samples[KIND_RX], value);
        frame = value[15:0];
        if (opening) begin
          if (last_pre_valid) check(16'(frame - last_pre_frame) != 0 && 16'(frame - last_pre_frame) < 16'h8000,
                                    $sformatf("%s: first frame after the rise %0d, frame %0d was moved before the \
fall", what, frame, last_pre_frame));
        end else if (frame != 16'(expected)) begin
          gaps += 16'(frame - expected);
          if (gaps > dropped) begin
            fault(KIND_RX, $sformatf("%s: descriptor %0d frame %0d holds frame %0d, %0d was due (%0d dropped \
by the port)", what, i, f, frame, 16'(expected), dropped));
            return;
          end
        end
        opening  = 0;
        expected = frame + 1;
        for (int s = 0; s < samples[KIND_RX]; s++) begin
          dmem_read(en_buf(KIND_RX, i) + 4 * (f * samples[KIND_RX] + s), value);
          if (value !== en_rx_sample(frame, s)) begin
            fault(KIND_RX, $sformatf("%s: descriptor %0d frame %0d sample %0d %08h, expected %08h", what, i, f, s,
                                     value, en_rx_sample(frame, s)));
            return;
          end
          checks++;
        end
      end
    end
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================
  task automatic run_kind(input int kind);
    for (int trial = 0; trial < TRIALS; trial++) begin
      int slots;
      int n;
      int held;
      int delay;
      bit short_form;
      int rise_gap;
      slots      = $urandom_range(1, 4);
      n          = $urandom_range(3, 5);
      short_form = trial >= TRIALS / 2;
      // the first trial is the plain case: some frames of descriptor 1 held
      if (trial == 0) begin
        slots = 3;
        n     = 5;
        held  = 2;
        delay = 40;
      end else begin
        held = $urandom_range(0, 2) == 0 ? 0 : $urandom_range(1, n);
        if (kind == KIND_COPY || $urandom_range(0, 2) != 0) delay = $urandom_range(0, 40);
        else delay = frame_cycles(slots) - $urandom_range(0, 60);
      end
      rise_gap = $urandom_range(0, 12);
      // the first short trial falls and rises just after the last frame of
      // descriptor 0 started, so that a copy job is still in flight
      if (trial == TRIALS / 2) begin
        held     = 0;
        delay    = $urandom_range(0, 5);
        rise_gap = $urandom_range(0, 8);
      end
      run_trial(kind, trial, slots, n, held, delay, short_form, rise_gap);
    end
  endtask

  initial if (on) begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    fork
      begin
        wait (cycle > 700_000);
        fail("watchdog: test still running after 700,000 cycles");
        $finish;
      end
    join_none

    reset_and_init();
    u_memory.latency_min = 20;
    u_memory.latency_max = 60;
    apb_write_latency(dma_reg(SPARE_CH, `RDN_DMA_CH_CTRL), 32'h0, apb_latency);
    $display("tb_system_enable: DMA window write acknowledged %0d cycles after its start", apb_latency);

    fork
      run_kind(KIND_RX);
      run_kind(KIND_TX);
      run_kind(KIND_COPY);
    join

    for (int kind = 0; kind < KINDS; kind++) begin
      string offsets;
      offsets = "";
      for (int i = 0; i < fall_offsets[kind].size(); i++) offsets = {offsets, $sformatf(" %0d", fall_offsets[kind][i])};
      $display("tb_system_enable: %s fall offsets from the trigger:%s", en_name(kind), offsets);
    end
    $display("tb_system_enable: SDOUT %0d frames checked, %0d silent, %0d undriven", tx_sent_frames, tx_sent_silent,
             tx_sent_undriven);
    check(tx_sent_frames > 0, "no TX frame checked on SDOUT");
    $display("tb_system_enable: %0d checks, %0d cycles", checks, cycle);
    if (!test_failed) $display("TEST PASSED");
    $finish;
  end
