// =============================================================================
// tb_inject_paths.svh : backdoor paths to the protected arrays
// =============================================================================
// Included inside tb_top. Every hierarchical path of the injection code is
// here, so a change of the array hierarchy touches this file only.

`define INJ_L1I  dut.u_core.u_fetch.u_l1i
`define INJ_L2   dut.u_l2
`define INJ_DMEM dut.u_dmem

// macro tiles behind the RAM wrappers
`define INJ_TILE(ram, row, col) ram.g_macros.g_tile_row[row].g_tile[col].g_m.u_macro.u_array.mem

// ===========================================================================
// L1 instruction cache: data (256 x 256 per way), check bits (256 x 56 per
// way, two 128 x 64 tiles, syllable s in bits 7s + 6 to 7s), tags (128 x 54,
// one 128 x 64 tile, way w in bits 27w + 26 to 27w)
// ===========================================================================
function automatic logic [255:0] inj_l1_data_read(input int way, input int row);
  if (way == 0) return `INJ_TILE(`INJ_L1I.g_way[0].u_data, 0, 0)[row];
  return `INJ_TILE(`INJ_L1I.g_way[1].u_data, 0, 0)[row];
endfunction

task automatic inj_l1_data_flip(input int way, input int row, input int bit_index);
  if (way == 0) `INJ_L1I.g_way[0].u_data.flip_bit(row, bit_index);
  else `INJ_L1I.g_way[1].u_data.flip_bit(row, bit_index);
endtask

function automatic logic [55:0] inj_l1_check_read(input int way, input int row);
  logic [63:0] word;
  if (way == 0 && row < 128) word = `INJ_TILE(`INJ_L1I.g_way[0].u_check, 0, 0)[row];
  else if (way == 0) word = `INJ_TILE(`INJ_L1I.g_way[0].u_check, 1, 0)[row-128];
  else if (row < 128) word = `INJ_TILE(`INJ_L1I.g_way[1].u_check, 0, 0)[row];
  else word = `INJ_TILE(`INJ_L1I.g_way[1].u_check, 1, 0)[row-128];
  return word[55:0];
endfunction

task automatic inj_l1_check_flip(input int way, input int row, input int bit_index);
  if (way == 0) `INJ_L1I.g_way[0].u_check.flip_bit(row, bit_index);
  else `INJ_L1I.g_way[1].u_check.flip_bit(row, bit_index);
endtask

function automatic logic [26:0] inj_l1_tag_read(input int way, input int set);
  logic [63:0] word;
  word = `INJ_TILE(`INJ_L1I.u_tags, 0, 0)[set];
  if (way == 0) return word[26:0];
  return word[53:27];
endfunction

// valid and lock flops, [way][set]
function automatic bit inj_l1_valid(input int way, input int set);
  return `INJ_L1I.valid_reg[way][set] === 1'b1;
endfunction

function automatic bit inj_l1_locked(input int way, input int set);
  return `INJ_L1I.lock_reg[way][set] === 1'b1;
endfunction

task automatic inj_l1_tag_flip(input int way, input int set, input int bit_index);
  `INJ_L1I.u_tags.flip_bit(set, 27 * way + bit_index);
endtask

// ===========================================================================
// L2: data banks (2048 x 72, two 39-bit tiles), tags (512 x 25 per way, two
// 256-row tiles)
// ===========================================================================
`define INJ_L2_WORD(bank) \
  {`INJ_TILE(`INJ_L2.u_data.g_bank[bank].u_ram, 0, 1)[row][32:0], `INJ_TILE(`INJ_L2.u_data.g_bank[bank].u_ram, 0, 0)[row]}

function automatic logic [71:0] inj_l2_data_read(input int bank, input int row);
  case (bank)
    0:       return `INJ_L2_WORD(0);
    1:       return `INJ_L2_WORD(1);
    2:       return `INJ_L2_WORD(2);
    3:       return `INJ_L2_WORD(3);
    4:       return `INJ_L2_WORD(4);
    5:       return `INJ_L2_WORD(5);
    6:       return `INJ_L2_WORD(6);
    default: return `INJ_L2_WORD(7);
  endcase
endfunction

task automatic inj_l2_data_flip(input int bank, input int row, input int bit_index);
  case (bank)
    0:       `INJ_L2.u_data.g_bank[0].u_ram.flip_bit(row, bit_index);
    1:       `INJ_L2.u_data.g_bank[1].u_ram.flip_bit(row, bit_index);
    2:       `INJ_L2.u_data.g_bank[2].u_ram.flip_bit(row, bit_index);
    3:       `INJ_L2.u_data.g_bank[3].u_ram.flip_bit(row, bit_index);
    4:       `INJ_L2.u_data.g_bank[4].u_ram.flip_bit(row, bit_index);
    5:       `INJ_L2.u_data.g_bank[5].u_ram.flip_bit(row, bit_index);
    6:       `INJ_L2.u_data.g_bank[6].u_ram.flip_bit(row, bit_index);
    default: `INJ_L2.u_data.g_bank[7].u_ram.flip_bit(row, bit_index);
  endcase
endtask

// ===========================================================================
// L2 line state: 512 x 23, four 128 x 64 tiles, valid of way w in bit w
// ===========================================================================
function automatic logic [22:0] inj_l2_state_read(input int set);
  logic [63:0] word;
  case (set / 128)
    0:       word = `INJ_TILE(`INJ_L2.u_sets.u_state.u_ram, 0, 0)[set % 128];
    1:       word = `INJ_TILE(`INJ_L2.u_sets.u_state.u_ram, 1, 0)[set % 128];
    2:       word = `INJ_TILE(`INJ_L2.u_sets.u_state.u_ram, 2, 0)[set % 128];
    default: word = `INJ_TILE(`INJ_L2.u_sets.u_state.u_ram, 3, 0)[set % 128];
  endcase
  return word[22:0];
endfunction

task automatic inj_l2_state_flip(input int set, input int bit_index);
  `INJ_L2.u_sets.u_state.u_ram.flip_bit(set, bit_index);
endtask

function automatic bit inj_l2_valid(input int way, input int set);
  logic [22:0] word;
  word = inj_l2_state_read(set);
  return word[way] === 1'b1;
endfunction

`define INJ_L2_TAG(way, tile) `INJ_TILE(`INJ_L2.u_tags.g_way[way].u_ram, tile, 0)[set % 256][24:0]

function automatic logic [24:0] inj_l2_tag_read(input int way, input int set);
  case ({way[1:0], set >= 256})
    3'b000:  return `INJ_L2_TAG(0, 0);
    3'b001:  return `INJ_L2_TAG(0, 1);
    3'b010:  return `INJ_L2_TAG(1, 0);
    3'b011:  return `INJ_L2_TAG(1, 1);
    3'b100:  return `INJ_L2_TAG(2, 0);
    3'b101:  return `INJ_L2_TAG(2, 1);
    3'b110:  return `INJ_L2_TAG(3, 0);
    default: return `INJ_L2_TAG(3, 1);
  endcase
endfunction

task automatic inj_l2_tag_flip(input int way, input int set, input int bit_index);
  case (way)
    0:       `INJ_L2.u_tags.g_way[0].u_ram.flip_bit(set, bit_index);
    1:       `INJ_L2.u_tags.g_way[1].u_ram.flip_bit(set, bit_index);
    2:       `INJ_L2.u_tags.g_way[2].u_ram.flip_bit(set, bit_index);
    default: `INJ_L2.u_tags.g_way[3].u_ram.flip_bit(set, bit_index);
  endcase
endtask

// ===========================================================================
// DMEM banks: 4096 x 72, two rows of two 2048 x 39 tiles
// ===========================================================================
`define INJ_DMEM_WORD(bank, tile) \
  {`INJ_TILE(`INJ_DMEM.g_bank[bank].u_bank.u_ram, tile, 1)[row % 2048][32:0], \
   `INJ_TILE(`INJ_DMEM.g_bank[bank].u_bank.u_ram, tile, 0)[row % 2048]}

function automatic logic [71:0] inj_dmem_read(input int bank, input int row);
  case ({bank[2:0], row >= 2048})
    4'h0:    return `INJ_DMEM_WORD(0, 0);
    4'h1:    return `INJ_DMEM_WORD(0, 1);
    4'h2:    return `INJ_DMEM_WORD(1, 0);
    4'h3:    return `INJ_DMEM_WORD(1, 1);
    4'h4:    return `INJ_DMEM_WORD(2, 0);
    4'h5:    return `INJ_DMEM_WORD(2, 1);
    4'h6:    return `INJ_DMEM_WORD(3, 0);
    4'h7:    return `INJ_DMEM_WORD(3, 1);
    4'h8:    return `INJ_DMEM_WORD(4, 0);
    4'h9:    return `INJ_DMEM_WORD(4, 1);
    4'hA:    return `INJ_DMEM_WORD(5, 0);
    4'hB:    return `INJ_DMEM_WORD(5, 1);
    4'hC:    return `INJ_DMEM_WORD(6, 0);
    4'hD:    return `INJ_DMEM_WORD(6, 1);
    4'hE:    return `INJ_DMEM_WORD(7, 0);
    default: return `INJ_DMEM_WORD(7, 1);
  endcase
endfunction

task automatic inj_dmem_flip(input int bank, input int row, input int bit_index);
  case (bank)
    0:       `INJ_DMEM.g_bank[0].u_bank.u_ram.flip_bit(row, bit_index);
    1:       `INJ_DMEM.g_bank[1].u_bank.u_ram.flip_bit(row, bit_index);
    2:       `INJ_DMEM.g_bank[2].u_bank.u_ram.flip_bit(row, bit_index);
    3:       `INJ_DMEM.g_bank[3].u_bank.u_ram.flip_bit(row, bit_index);
    4:       `INJ_DMEM.g_bank[4].u_bank.u_ram.flip_bit(row, bit_index);
    5:       `INJ_DMEM.g_bank[5].u_bank.u_ram.flip_bit(row, bit_index);
    6:       `INJ_DMEM.g_bank[6].u_bank.u_ram.flip_bit(row, bit_index);
    default: `INJ_DMEM.g_bank[7].u_bank.u_ram.flip_bit(row, bit_index);
  endcase
endtask
