// =============================================================================
// rdn_issue_steer.v : operand steering to the execution slots
// =============================================================================
`include "rdn_defs.vh"
`include "rdn_core_defs.vh"

module rdn_issue_steer (
    // IS
    input  wire [               `RDN_CORE_SLOTS*32-1:0] is_syl,
    input  wire [                                  1:0] is_slot_valid,
    input  wire [                     4*`RDN_GPR_W-1:0] rf_rd_gpr_data,
    output wire [                                271:0] is_mul_op,
    output reg  [            2*4*`RDN_CORE_AREG_WP-1:0] is_areg_fwd,
    // EX1
    input  wire                                         ex1_valid,
    input  wire                                         ex1_clean,
    input  wire [                                  1:0] ex1_ls,
    input  wire [               `RDN_CORE_SLOTS*32-1:0] ex1_syl,
    input  wire [     `RDN_CORE_GPR_SRC*`RDN_GPR_W-1:0] ex1_op,
    input  wire [                                271:0] ex1_mul_op,
    input  wire [      `RDN_CORE_ACC_WP*`RDN_ACC_W-1:0] ex1_acc_op,
    input  wire [                                255:0] ex1_areg_op,
    input  wire [            2*4*`RDN_CORE_AREG_WP-1:0] ex1_areg_fwd,
    input  wire [                `RDN_CORE_AREG_WP-1:0] ex1_areg_we,
    input  wire [`RDN_CORE_AREG_WP*`RDN_AREG_IDX_W-1:0] ex1_areg_idx,
    input  wire [             `RDN_CORE_AREG_WP*32-1:0] ex2_areg_data,
    // MAC/ALU slots 0 and 1
    output wire [                                 63:0] mac_ex1_syl,
    output wire [                                 63:0] mac_ex1_a,
    output wire [                                 63:0] mac_ex1_b,
    output wire [                                271:0] mac_ex1_mul_op,
    output wire [                                143:0] mac_ex1_acc,
    // LSU slots 2 and 3
    output wire [                                  1:0] lsu_ex1_valid,
    output wire [                                 63:0] lsu_ex1_syl,
    output wire [                                 63:0] lsu_ex1_p,
    output wire [                                 63:0] lsu_ex1_m,
    output wire [                                 63:0] lsu_ex1_b,
    output wire [                                 63:0] lsu_ex1_l,
    output wire [                                 63:0] lsu_ex1_gpr,
    output wire [                                127:0] lsu_ex1_sdata,
    output reg  [                                  1:0] ex1_st_we,
    output reg  [                                127:0] ex1_st_data,
    output reg  [                                  5:0] ex1_st_size
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam integer GW = `RDN_GPR_W;
  localparam integer AW = `RDN_ACC_W;
  localparam integer RWP = `RDN_CORE_AREG_WP;
  localparam integer RI = `RDN_AREG_IDX_W;
  localparam integer MUL_HALF_W = GW / 2 + 1;
  localparam integer MUL_OP_W = 8 * MUL_HALF_W;
  localparam integer AREG_KINDS = 4;

  genvar g;
  integer i;

  // ===========================================================================
  // IS operands
  // ===========================================================================
  // Multiplier operands of slots 0 and 1, one copy for each of the four
  // products: {b_lo, a_hi, b_hi, a_lo} of the cross products, then
  // {b_hi, b_lo, a_hi, a_lo}. A dual MAC leaves the cross products unused.
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_mul_op
      wire [4:0] mul_opcode = is_syl[g*32+26+:5];
      wire [5:0] mul_func = is_syl[g*32+:6];
      wire [GW-1:0] mul_a = rf_rd_gpr_data[(2*g)*GW+:GW];
      wire [GW-1:0] mul_b = rf_rd_gpr_data[(2*g+1)*GW+:GW];
      wire mul_op = (mul_opcode == `RDN_OP_MUL);
      wire mac_op = (mul_opcode == `RDN_OP_MAC);
      wire mul_used = is_slot_valid[g] && (mul_op || mac_op);
      wire mul_dual = mac_op && mul_func[`RDN_MAC_DUAL];
      wire mul_unsigned = (mac_op && mul_func[`RDN_MAC_UNS]) ||
                          (mul_op && (mul_func == `RDN_MUL_MULHU));
      wire [MUL_OP_W/2-1:0] mul_fields = {
        !mul_unsigned && mul_b[GW-1],
        mul_b[GW-1:GW/2],
        mul_dual && !mul_unsigned && mul_b[GW/2-1],
        mul_b[GW/2-1:0],
        !mul_unsigned && mul_a[GW-1],
        mul_a[GW-1:GW/2],
        mul_dual && !mul_unsigned && mul_a[GW/2-1],
        mul_a[GW/2-1:0]
      };
      wire [MUL_OP_W/2-1:0] cross_fields = {
        mul_fields[2*MUL_HALF_W+:MUL_HALF_W],
        mul_fields[1*MUL_HALF_W+:MUL_HALF_W],
        mul_fields[3*MUL_HALF_W+:MUL_HALF_W],
        mul_fields[0*MUL_HALF_W+:MUL_HALF_W]
      };
      assign is_mul_op[g*MUL_OP_W+:MUL_OP_W] = {
        cross_fields & {(MUL_OP_W / 2) {mul_used && !mul_dual}},
        mul_fields & {(MUL_OP_W / 2) {mul_used}}
      };
    end
  endgenerate

  // Address registers written by the bundle in EX1 reach the next bundle
  // from the EX2 register, beside the address units. The select is built
  // here from registered indices, and port 1 wins as in the bypass.
  reg     [              RI-1:0] areg_fwd_idx;
  reg                            areg_fwd_taken;
  integer                        areg_slot;
  integer                        areg_kind;
  integer                        areg_port;

  always @* begin
    for (areg_slot = 0; areg_slot < 2; areg_slot = areg_slot + 1) begin
      for (areg_kind = 0; areg_kind < AREG_KINDS; areg_kind = areg_kind + 1) begin
        areg_fwd_idx   = {areg_kind[1:0], is_syl[(2+areg_slot)*32+16+:3]};
        areg_fwd_taken = 1'b0;
        for (areg_port = RWP - 1; areg_port >= 0; areg_port = areg_port - 1) begin
          is_areg_fwd[(areg_slot*AREG_KINDS+areg_kind)*RWP+areg_port] =
              ex1_valid && ex1_areg_we[areg_port] && !areg_fwd_taken &&
              (ex1_areg_idx[areg_port*RI+:RI] == areg_fwd_idx);
          if (is_areg_fwd[(areg_slot*AREG_KINDS+areg_kind)*RWP+areg_port]) areg_fwd_taken = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // EX1 operands
  // ===========================================================================
  // address-register operands of EX1, forwarded or as read at IS
  reg     [2*AREG_KINDS*32-1:0] ex1_areg_val;
  integer                       op_index;
  integer                       op_port;

  always @* begin
    for (op_index = 0; op_index < 2 * AREG_KINDS; op_index = op_index + 1) begin
      ex1_areg_val[op_index*32+:32] = ex1_areg_op[op_index*32+:32] &
                                      {32{!(|ex1_areg_fwd[op_index*RWP+:RWP])}};
      for (op_port = 0; op_port < RWP; op_port = op_port + 1) begin
        ex1_areg_val[op_index*32+:32] = ex1_areg_val[op_index*32+:32] |
            (ex2_areg_data[op_port*32+:32] & {32{ex1_areg_fwd[op_index*RWP+op_port]}});
      end
    end
  end

  generate
    for (g = 0; g < 2; g = g + 1) begin : g_mac_ops
      assign mac_ex1_syl[g*32+:32] = ex1_syl[g*32+:32];
      assign mac_ex1_a[g*32+:32] = ex1_op[(2*g)*GW+:GW];
      assign mac_ex1_b[g*32+:32] = ex1_op[(2*g+1)*GW+:GW];
      assign mac_ex1_mul_op[g*MUL_OP_W+:MUL_OP_W] = ex1_mul_op[g*MUL_OP_W+:MUL_OP_W];
      assign mac_ex1_acc[g*AW+:AW] = ex1_acc_op[g*AW+:AW];
    end
    for (g = 0; g < 2; g = g + 1) begin : g_lsu_ops
      assign lsu_ex1_valid[g]        = ex1_clean && ex1_ls[g];
      assign lsu_ex1_syl[g*32+:32]   = ex1_syl[(2+g)*32+:32];
      assign lsu_ex1_p[g*32+:32]     = ex1_areg_val[(g*4+0)*32+:32];
      assign lsu_ex1_m[g*32+:32]     = ex1_areg_val[(g*4+1)*32+:32];
      assign lsu_ex1_b[g*32+:32]     = ex1_areg_val[(g*4+2)*32+:32];
      assign lsu_ex1_l[g*32+:32]     = ex1_areg_val[(g*4+3)*32+:32];
      assign lsu_ex1_gpr[g*32+:32]   = ex1_op[(4+2*g)*GW+:GW];
      assign lsu_ex1_sdata[g*64+:64] = {ex1_op[(5+2*g)*GW+:GW], ex1_op[(4+2*g)*GW+:GW]};
    end
  endgenerate

  // store trace fields
  reg [ 63:0] st_raw;
  reg [  2:0] st_sz;
  always @* begin
    for (i = 0; i < 2; i = i + 1) begin
      st_sz = ex1_syl[(2+i)*32+13+:3];
      st_raw = lsu_ex1_sdata[i*64+:64];
      ex1_st_we[i] = lsu_ex1_valid[i] && (ex1_syl[(2+i)*32+26+:5] == `RDN_OP_ST);
      ex1_st_size[i*3+:3] = st_sz;
      case (st_sz)
        `RDN_LS_B: ex1_st_data[i*64+:64] = {56'd0, st_raw[7:0]};
        `RDN_LS_H: ex1_st_data[i*64+:64] = {48'd0, st_raw[15:0]};
        `RDN_LS_W: ex1_st_data[i*64+:64] = {32'd0, st_raw[31:0]};
        default:   ex1_st_data[i*64+:64] = st_raw;
      endcase
    end
  end

endmodule
