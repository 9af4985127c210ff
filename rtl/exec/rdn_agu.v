// =============================================================================
// rdn_agu.v : address generation for one load-store slot
// =============================================================================

`include "rdn_defs.vh"

module rdn_agu #(
    parameter integer WORD_W = 32,
    parameter integer DATA_W = 64
) (
    input  wire                valid,
    input  wire [  WORD_W-2:0] syl,
    input  wire [  WORD_W-1:0] areg_p,
    input  wire [  WORD_W-1:0] areg_m,
    input  wire [  WORD_W-1:0] areg_b,
    input  wire [  WORD_W-1:0] areg_l,
    input  wire [  WORD_W-1:0] gpr,
    input  wire [  DATA_W-1:0] sdata,
    output wire [  WORD_W-1:0] ea,
    output wire                is_load,
    output wire                is_store,
    output wire [         2:0] size,
    output wire                mmio_space,
    output reg  [         4:0] exc,
    output reg                 aux_we,
    output wire [         4:0] aux_idx,
    output reg  [  WORD_W-1:0] aux_data,
    output reg  [  WORD_W-1:0] gpr_data,
    output wire [DATA_W/8-1:0] byte_mask,
    output reg  [  DATA_W-1:0] store_data
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam integer LOW_W = 6;
  localparam integer IMM13_W = 13;
  localparam integer IMM14_W = 14;
  localparam integer BYTES_W = DATA_W / 8;
  localparam integer DMEM_HI = 18;
  localparam integer MMIO_HI = 16;
  localparam integer RD_LSB = 21;
  localparam [WORD_W-1:0] MMIO_BASE = `RDN_MMIO_BASE;

  // ===========================================================================
  // Decode
  // ===========================================================================
  wire [4:0] opcode = syl[`RDN_SYL_OP];
  wire [1:0] mode = syl[`RDN_SYL_LS_MODE];
  wire [2:0] areg_n = syl[`RDN_SYL_LS_AREG];
  wire [IMM13_W-1:0] imm13 = syl[`RDN_SYL_LS_IMM];
  wire [IMM14_W-1:0] imm14 = syl[15:2];
  wire [1:0] agu_func = syl[1:0];

  assign size = syl[`RDN_SYL_LS_SIZE];

  wire size_is_d = (size == `RDN_LS_D);
  wire pair_ok = !size_is_d || !syl[RD_LSB];
  wire load_size_ok = (size <= `RDN_LS_D);
  wire store_size_ok = (size == `RDN_LS_B) || (size == `RDN_LS_H) ||
                       (size == `RDN_LS_W) || size_is_d;

  assign is_load  = valid && (opcode == `RDN_OP_LD) && load_size_ok && pair_ok;
  assign is_store = valid && (opcode == `RDN_OP_ST) && store_size_ok && pair_ok;
  wire is_access = is_load || is_store;
  wire is_areg_op = valid && (opcode == `RDN_OP_AGU);

  // ===========================================================================
  // Effective address
  // ===========================================================================
  wire [WORD_W-1:0] imm13_sext = {{(WORD_W - IMM13_W) {imm13[IMM13_W-1]}}, imm13};
  wire [WORD_W-1:0] p_plus_imm = areg_p + imm13_sext;
  wire offset_mode = (mode == `RDN_AM_OFFSET);

  // The low bits come from their own short adder, so the bank number and the
  // alignment check do not wait for the full carry chain.
  wire [LOW_W-1:0] ea_low = offset_mode ? (areg_p[LOW_W-1:0] + imm13[LOW_W-1:0]) :
                                          areg_p[LOW_W-1:0];
  wire [WORD_W-1:LOW_W] ea_high = offset_mode ? p_plus_imm[WORD_W-1:LOW_W] : areg_p[WORD_W-1:LOW_W];
  assign ea = {ea_high, ea_low};

  // ===========================================================================
  // Checks
  // ===========================================================================
  reg [1:0] size_log;
  always @* begin
    case (size)
      `RDN_LS_B, `RDN_LS_BU: size_log = 2'd0;
      `RDN_LS_H, `RDN_LS_HU: size_log = 2'd1;
      `RDN_LS_W: size_log = 2'd2;
      default: size_log = 2'd3;
    endcase
  end

  reg misaligned;
  always @* begin
    case (size_log)
      2'd0: misaligned = 1'b0;
      2'd1: misaligned = ea_low[0];
      2'd2: misaligned = |ea_low[1:0];
      default: misaligned = |ea_low[2:0];
    endcase
  end

  wire dmem_space = (ea_high[WORD_W-1:DMEM_HI] == {(WORD_W - DMEM_HI) {1'b0}});
  assign mmio_space = is_access && (ea_high[WORD_W-1:MMIO_HI] == MMIO_BASE[WORD_W-1:MMIO_HI]);
  wire mmio_bad_size = mmio_space && (size != `RDN_LS_W);

  always @* begin
    exc = `RDN_CAUSE_NONE;
    if (is_access) begin
      if (misaligned) exc = `RDN_CAUSE_MISALIGN;
      else if ((!dmem_space && !mmio_space) || mmio_bad_size) exc = `RDN_CAUSE_ACCESS;
    end
  end

  // ===========================================================================
  // Store lanes
  // ===========================================================================
  reg [BYTES_W-1:0] size_bytes;
  always @* begin
    case (size_log)
      2'd0: begin
        size_bytes = {{(BYTES_W - 1) {1'b0}}, 1'b1};
        store_data = {8{sdata[7:0]}};
      end
      2'd1: begin
        size_bytes = {{(BYTES_W - 2) {1'b0}}, 2'b11};
        store_data = {4{sdata[15:0]}};
      end
      2'd2: begin
        size_bytes = {{(BYTES_W - 4) {1'b0}}, 4'hF};
        store_data = {2{sdata[31:0]}};
      end
      default: begin
        size_bytes = {BYTES_W{1'b1}};
        store_data = sdata;
      end
    endcase
  end

  assign byte_mask = size_bytes << ea_low[2:0];

  // ===========================================================================
  // Post-modify
  // ===========================================================================
  // circ(p, m, b, l) compares q = p + m against b + l and b. Both compares
  // are taken from the upper bits of one multi-operand sum and the two carries
  // out of q and b + l, so no compare waits on a 32-bit add.
  localparam integer EXT_W = WORD_W + 3;

  wire [WORD_W:0] q_carry = {1'b0, areg_p} + {1'b0, areg_m};
  wire [WORD_W:0] end_carry = {1'b0, areg_b} + {1'b0, areg_l};
  wire [WORD_W-1:0] q_value = q_carry[WORD_W-1:0];

  wire [EXT_W-1:0] p_ext = {3'b000, areg_p};
  wire [EXT_W-1:0] m_ext = {3'b000, areg_m};
  wire [EXT_W-1:0] b_ext = {3'b000, areg_b};
  wire [EXT_W-1:0] l_ext = {3'b000, areg_l};
  /* verilator lint_off UNUSEDSIGNAL */
  // only the bits above the word decide the compares
  wire [EXT_W-1:0] past_end_sum = p_ext + m_ext - b_ext - l_ext;
  wire [EXT_W-1:0] below_base_sum = p_ext + m_ext - b_ext;
  wire [2:0] past_end_hi = past_end_sum[EXT_W-1:WORD_W] - {2'b00, q_carry[WORD_W]} +
                           {2'b00, end_carry[WORD_W]};
  wire [2:0] below_base_hi = below_base_sum[EXT_W-1:WORD_W] - {2'b00, q_carry[WORD_W]};
  /* verilator lint_on UNUSEDSIGNAL */
  wire past_end = !past_end_hi[2];
  wire below_base = below_base_hi[2];

  wire [WORD_W-1:0] q_minus_l = areg_p + areg_m - areg_l;
  wire [WORD_W-1:0] q_plus_l = areg_p + areg_m + areg_l;
  wire m_negative = areg_m[WORD_W-1];
  wire circ_off = (areg_l == {WORD_W{1'b0}});

  reg [WORD_W-1:0] circ_value;
  always @* begin
    circ_value = q_value;
    if (!circ_off && !m_negative && past_end) circ_value = q_minus_l;
    if (!circ_off && m_negative && below_base) circ_value = q_plus_l;
  end

  function [WORD_W-1:0] reverse_bits;
    input [WORD_W-1:0] value;
    reg [WORD_W-1:0] reversed;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < WORD_W; bit_index = bit_index + 1) begin
        reversed[bit_index] = value[WORD_W-1-bit_index];
      end
      reverse_bits = reversed;
    end
  endfunction

  wire [WORD_W-1:0] bitrev_value = reverse_bits(reverse_bits(areg_p) + reverse_bits(areg_m));

  // ===========================================================================
  // Address-register results
  // ===========================================================================
  wire [1:0] areg_kind = syl[`RDN_SYL_LS_MODE];

  reg [WORD_W-1:0] areg_selected;
  always @* begin
    case (areg_kind)
      `RDN_AREG_P: areg_selected = areg_p;
      `RDN_AREG_M: areg_selected = areg_m;
      `RDN_AREG_B: areg_selected = areg_b;
      default: areg_selected = areg_l;
    endcase
  end

  wire [WORD_W-1:0] imm14_sext = {{(WORD_W - IMM14_W) {imm14[IMM14_W-1]}}, imm14};

  assign aux_idx = is_areg_op ? {areg_kind, areg_n} : {`RDN_AREG_P, areg_n};

  always @* begin
    aux_we   = 1'b0;
    aux_data = p_plus_imm;
    gpr_data = areg_selected;
    if (is_access) begin
      aux_we = !offset_mode;
      case (mode)
        `RDN_AM_CIRC: aux_data = circ_value;
        `RDN_AM_BITREV: aux_data = bitrev_value;
        default: aux_data = p_plus_imm;
      endcase
    end else if (is_areg_op) begin
      case (agu_func)
        `RDN_AGU_MOVAR: begin
          aux_we   = 1'b1;
          aux_data = gpr;
        end
        `RDN_AGU_AADDI: begin
          aux_we   = 1'b1;
          aux_data = areg_selected + imm14_sext;
        end
        default: aux_we = 1'b0;
      endcase
    end
  end

endmodule
