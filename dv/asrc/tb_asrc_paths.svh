// =============================================================================
// tb_asrc_paths.svh : converter storage reached by the testbench backdoor
// =============================================================================

// sample buffer: one word per channel and entry, {channel, entry}
`define ASRC_BUFFER_RAM dut.u_buf.u_ram
`define ASRC_BUFFER_BITS 47

// half-band buffer: entry 0 to 255 of a channel, spread over four banks
`define ASRC_HB_FLIP(channel, entry, bit_index) \
  dut.u_hbuf.flip_bit((channel) * 256 + (entry), bit_index)

// output FIFO entry of a channel and slot; two flipped bits are detected
// and not corrected
`define ASRC_OUT_FIFO_BIT(c, slot) dut.u_fifo.g_out[c].mem[slot][1:0]
`define ASRC_OUT_FIFO_FLIP(channel, slot) \
  case (channel) \
    0: `ASRC_OUT_FIFO_BIT(0, slot) = ~`ASRC_OUT_FIFO_BIT(0, slot); \
    1: `ASRC_OUT_FIFO_BIT(1, slot) = ~`ASRC_OUT_FIFO_BIT(1, slot); \
    2: `ASRC_OUT_FIFO_BIT(2, slot) = ~`ASRC_OUT_FIFO_BIT(2, slot); \
    3: `ASRC_OUT_FIFO_BIT(3, slot) = ~`ASRC_OUT_FIFO_BIT(3, slot); \
    4: `ASRC_OUT_FIFO_BIT(4, slot) = ~`ASRC_OUT_FIFO_BIT(4, slot); \
    5: `ASRC_OUT_FIFO_BIT(5, slot) = ~`ASRC_OUT_FIFO_BIT(5, slot); \
    6: `ASRC_OUT_FIFO_BIT(6, slot) = ~`ASRC_OUT_FIFO_BIT(6, slot); \
    7: `ASRC_OUT_FIFO_BIT(7, slot) = ~`ASRC_OUT_FIFO_BIT(7, slot); \
    8: `ASRC_OUT_FIFO_BIT(8, slot) = ~`ASRC_OUT_FIFO_BIT(8, slot); \
    9: `ASRC_OUT_FIFO_BIT(9, slot) = ~`ASRC_OUT_FIFO_BIT(9, slot); \
    10: `ASRC_OUT_FIFO_BIT(10, slot) = ~`ASRC_OUT_FIFO_BIT(10, slot); \
    11: `ASRC_OUT_FIFO_BIT(11, slot) = ~`ASRC_OUT_FIFO_BIT(11, slot); \
    12: `ASRC_OUT_FIFO_BIT(12, slot) = ~`ASRC_OUT_FIFO_BIT(12, slot); \
    13: `ASRC_OUT_FIFO_BIT(13, slot) = ~`ASRC_OUT_FIFO_BIT(13, slot); \
    14: `ASRC_OUT_FIFO_BIT(14, slot) = ~`ASRC_OUT_FIFO_BIT(14, slot); \
    15: `ASRC_OUT_FIFO_BIT(15, slot) = ~`ASRC_OUT_FIFO_BIT(15, slot); \
    default: ; \
  endcase
