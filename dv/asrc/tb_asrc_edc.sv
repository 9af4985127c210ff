// =============================================================================
// tb_asrc_edc.sv : converter single-bit storage errors corrected and logged
// =============================================================================
`timescale 1ps / 1ps
`include "rdn_defs.vh"
`define ASRC_EDC

// The script of tb_asrc runs unchanged, with its double flips checked
// against the model. Single flips are added here on channels that the script
// leaves alone, so every sample must still equal the model, and each
// corrected error must name a flip made here. The script's bad input word
// is turned into two flips in its FIFO entry.
module tb_asrc_edc;

`include "tb_asrc_body.svh"

  // ===========================================================================
  // Code columns, as the SECDED code orders them
  // ===========================================================================
  localparam int STORAGE_BUF = 1;
  localparam int STORAGE_IN = 2;
  localparam int STORAGE_OUT = 3;
  localparam int STORAGE_HALF = 4;
  localparam int HALF_DEPTH = 256;
  localparam int FLIP_GAP = 20_000;
  localparam int FLIP_START = 200_000;
  localparam int FLIP_TRIES = 4_000;

  function automatic logic [6:0] column(int data_w, int bit_index);
    int found = 0;
    if (bit_index >= data_w) return 7'(1 << (bit_index - data_w));
    for (int weight = 3; weight <= 5; weight += 2) begin
      for (int value = 0; value < 128; value++) begin
        if ($countones(value) == weight) begin
          if (found == bit_index) return 7'(value);
          found++;
        end
      end
    end
    return 7'd0;
  endfunction

  // ===========================================================================
  // Known-bad mask: one more flip never decodes as a single
  // ===========================================================================
  logic [39:0] mask_data;
  logic [ 6:0] mask_check;
  logic [ 6:0] mask_good;
  logic [39:0] mask_fixed;
  logic [ 6:0] mask_synd;
  logic        mask_single;
  logic        mask_double;

  rdn_secded7_enc #(
      .DATA_W(40)
  ) u_mask_enc (
      .data (mask_data),
      .check(mask_good)
  );

  rdn_secded7_dec #(
      .DATA_W(40)
  ) u_mask_dec (
      .data          (mask_data),
      .check         (mask_check),
      .data_corrected(mask_fixed),
      .syndrome      (mask_synd),
      .err_single    (mask_single),
      .err_double    (mask_double)
  );

  int mask_checked = 0;

  task automatic check_mask();
    for (int word = 0; word < 16; word++) begin
      automatic logic [39:0] value = {$urandom, $urandom};
      for (int bit_index = -1; bit_index < 47; bit_index++) begin
        automatic logic [46:0] entry;
        mask_data = value;
        #1;
        entry = {mask_good ^ `RDN_ASRC_BAD_MASK, value};
        if (bit_index >= 0) entry[bit_index] = !entry[bit_index];
        mask_data  = entry[39:0];
        mask_check = entry[46:40];
        #1;
        if (mask_single || !mask_double)
          fail($sformatf("marked word %010h with bit %0d flipped decodes as single %0b double %0b",
                         value, bit_index, mask_single, mask_double));
        mask_checked++;
      end
    end
  endtask

  // ===========================================================================
  // Flips made, and corrected errors logged
  // ===========================================================================
  typedef struct {
    int storage;
    int channel;
    int entry;
    logic [6:0] synd;
    bit seen;
  } flip_t;

  flip_t flips[$];
  int flips_made[5];
  int logged[5];
  bit buffer_used[CHANNELS*DEPTH];
  bit half_used[CHANNELS*HALF_DEPTH];

  task automatic edc_corrected(logic [7:0] synd, logic [31:0] addr);
    automatic int storage = int'(addr[14:12]);
    automatic int channel = int'(addr[11:8]);
    automatic int entry = (storage == STORAGE_BUF) ? int'(addr[5:0]) :
                          (storage == STORAGE_HALF) ? int'(addr[7:0]) : int'(addr[1:0]);
    automatic int hit = -1;
    foreach (flips[i]) begin
      if ((hit < 0) && (flips[i].storage == storage) && (flips[i].channel == channel) &&
          (flips[i].entry == entry) && (flips[i].synd == synd[6:0]) &&
          ((storage == STORAGE_BUF) || (storage == STORAGE_HALF) || !flips[i].seen))
        hit = i;
    end
    if ((synd[7] !== 1'b0) || (addr[31:15] !== 17'd0) ||
        ((storage != STORAGE_HALF) && (addr[7:6] !== 2'd0)) ||
        ((storage != STORAGE_BUF) && (storage != STORAGE_HALF) && (addr[5:2] !== 4'd0)))
      fail($sformatf("corrected error %02h/%08h has a malformed log", synd, addr));
    else if (hit < 0)
      fail($sformatf("corrected error %02h/%08h matches no flip made", synd, addr));
    else begin
      flips[hit].seen = 1'b1;
      logged[storage]++;
    end
  endtask

  // channels that the script flips, resets or feeds with bad parity
  function automatic bit left_alone(int channel);
    return active[channel] && !(channel inside {0, 1, 2, 4, 8});
  endfunction

  function automatic int pick_channel();
    for (int tries = 0; tries < 64; tries++) begin
      automatic int channel = rnd(0, CHANNELS - 1);
      if (left_alone(channel)) return channel;
    end
    return -1;
  endfunction

  // ===========================================================================
  // Flips
  // ===========================================================================
  // Entries of the FIFOs, read or written by channel and slot
`define EDC_ARM(fifo, c) \
  if (store) dut.u_fifo.fifo[c].mem[slot] = value; \
  else value = dut.u_fifo.fifo[c].mem[slot];

  task automatic fifo_entry(int storage, int channel, int slot, bit store, inout logic [38:0] value);
    if (storage == STORAGE_IN)
      case (channel)
        3: `EDC_ARM(g_in, 3)
        5: `EDC_ARM(g_in, 5)
        6: `EDC_ARM(g_in, 6)
        7: `EDC_ARM(g_in, 7)
        9: `EDC_ARM(g_in, 9)
        10: `EDC_ARM(g_in, 10)
        11: `EDC_ARM(g_in, 11)
        12: `EDC_ARM(g_in, 12)
        13: `EDC_ARM(g_in, 13)
        14: `EDC_ARM(g_in, 14)
        15: `EDC_ARM(g_in, 15)
        default: fail($sformatf("no input FIFO entry for channel %0d", channel));
      endcase
    else
      case (channel)
        3: `EDC_ARM(g_out, 3)
        5: `EDC_ARM(g_out, 5)
        6: `EDC_ARM(g_out, 6)
        7: `EDC_ARM(g_out, 7)
        9: `EDC_ARM(g_out, 9)
        10: `EDC_ARM(g_out, 10)
        11: `EDC_ARM(g_out, 11)
        12: `EDC_ARM(g_out, 12)
        13: `EDC_ARM(g_out, 13)
        14: `EDC_ARM(g_out, 14)
        15: `EDC_ARM(g_out, 15)
        default: fail($sformatf("no output FIFO entry for channel %0d", channel));
      endcase
  endtask

  // A FIFO entry that still holds the last flip made in it, because it was
  // neither read nor written since, is not flipped again.
  logic [38:0] fifo_last[4][CHANNELS][4];

  task automatic flip_fifo(int storage, int channel, int slot, int bit_index, output bit made);
    logic [38:0] value;
    fifo_entry(storage, channel, slot, 1'b0, value);
    made = 1'b0;
    if (value === fifo_last[storage][channel][slot]) return;
    value[bit_index] = !value[bit_index];
    fifo_entry(storage, channel, slot, 1'b1, value);
    fifo_last[storage][channel][slot] = value;
    made = 1'b1;
  endtask

  // The newest FIFO entry is flipped, which is not being written, and the
  // buffer entry is one not flipped before, so that no entry ever holds two
  // flips. An output entry already on offer is popped unread, and its flip
  // stays in storage until the slot is written again.
  task automatic flip_one(int storage, output bit made);
    automatic int channel = pick_channel();
    automatic int entry;
    automatic int bit_index;
    automatic int data_w;
    automatic logic [1:0] slot;
    made = 1'b0;
    if (channel < 0) return;
    case (storage)
      STORAGE_BUF: begin
        data_w    = 40;
        entry     = rnd(0, DEPTH - 1);
        bit_index = rnd(0, 46);
        if (buffer_used[channel*DEPTH+entry]) return;
        buffer_used[channel*DEPTH+entry] = 1'b1;
        `ASRC_BUFFER_RAM.flip_bit(channel * DEPTH + entry, bit_index);
      end
      STORAGE_HALF: begin
        data_w    = 40;
        entry     = rnd(0, HALF_DEPTH - 1);
        bit_index = rnd(0, 46);
        if (half_used[channel*HALF_DEPTH+entry]) return;
        half_used[channel*HALF_DEPTH+entry] = 1'b1;
        `ASRC_HB_FLIP(channel, entry, bit_index);
      end
      STORAGE_IN: begin
        data_w = 32;
        if (dut.u_fifo.in_count_reg[channel] == 3'd0) return;
        slot = dut.u_fifo.in_rd_reg[channel] + 2'(dut.u_fifo.in_count_reg[channel] - 3'd1);
        entry = int'(slot);
        bit_index = rnd(0, 38);
        flip_fifo(storage, channel, entry, bit_index, made);
        if (!made) return;
      end
      default: begin
        data_w = 24;
        if (dut.u_fifo.out_count_reg[channel] == 3'd0) return;
        slot = dut.u_fifo.out_rd_reg[channel] + 2'(dut.u_fifo.out_count_reg[channel] - 3'd1);
        entry = int'(slot);
        bit_index = rnd(0, 30);
        flip_fifo(storage, channel, entry, bit_index, made);
        if (!made) return;
      end
    endcase
    flips.push_back('{storage, channel, entry, column(data_w, bit_index), 1'b0});
    flips_made[storage]++;
    made = 1'b1;
  endtask

  initial begin
    check_mask();
    wait (rst_n);
    repeat (FLIP_START) @(posedge clk);
    forever begin
      for (int storage = STORAGE_BUF; storage <= STORAGE_HALF; storage++) begin
        automatic bit made = 1'b0;
        repeat (FLIP_GAP) @(posedge clk);
        for (int tries = 0; (tries < FLIP_TRIES) && !made; tries++) begin
          @(negedge clk);
          flip_one(storage, made);
        end
      end
    end
  end

  // ===========================================================================
  // Two flips in one input FIFO entry
  // ===========================================================================
  // The script feeds channel 1 one word with bad endpoint parity, which is
  // stored marked. Here that entry is rewritten as the word's own code with
  // two flipped bits, an error that the model handles exactly as the mark.
  function automatic logic [6:0] check_of(logic [31:0] data);
    logic [6:0] check = 7'd0;
    for (int bit_index = 0; bit_index < 32; bit_index++)
      if (data[bit_index]) check ^= column(32, bit_index);
    return check;
  endfunction

  int in_doubles = 0;

  always @(negedge clk) begin
    if (rst_n) begin
      for (int slot = 0; slot < 4; slot++) begin
        automatic logic [38:0] entry = dut.u_fifo.g_in[1].mem[slot];
        if ((check_of(entry[31:0]) ^ entry[38:32]) == `RDN_ASRC_BAD_MASK) begin
          automatic int first = rnd(0, 38);
          automatic int second = (first + rnd(1, 38)) % 39;
          entry[38:32] = check_of(entry[31:0]);
          entry[first] = !entry[first];
          entry[second] = !entry[second];
          dut.u_fifo.g_in[1].mem[slot] = entry;
          in_doubles++;
        end
      end
    end
  end

  // ===========================================================================
  // Summary
  // ===========================================================================
  task automatic edc_final();
    automatic int unseen[5] = '{0, 0, 0, 0, 0};
    foreach (flips[i]) if (!flips[i].seen) unseen[flips[i].storage]++;
    $display("known-bad mask: %0d marked words decoded as double", mask_checked);
    $display("input FIFO: %0d marked entries rewritten with two flips", in_doubles);
    if (in_doubles == 0) fail("no input FIFO entry with two flips");
    for (int storage = STORAGE_BUF; storage <= STORAGE_HALF; storage++) begin
      $display("storage %0d: %0d single flips, %0d corrected errors logged, %0d flips never read",
               storage, flips_made[storage], logged[storage], unseen[storage]);
      if (logged[storage] == 0) fail($sformatf("storage %0d: no corrected error logged", storage));
    end
  endtask

endmodule
