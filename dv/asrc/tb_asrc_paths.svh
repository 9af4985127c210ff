// =============================================================================
// tb_asrc_paths.svh : converter storage reached by the testbench backdoor
// =============================================================================

// sample buffer: one word per channel and entry, {channel, entry}
`define ASRC_BUFFER_RAM dut.u_buf.u_ram

// output FIFO entry of a channel and slot; bit 0 breaks its parity
`define ASRC_OUT_FIFO_FLIP(channel, slot) \
  dut.u_fifo.out_mem[(channel) * 4 + (slot)][0] = !dut.u_fifo.out_mem[(channel) * 4 + (slot)][0]
