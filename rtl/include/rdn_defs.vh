// =============================================================================
// rdn_defs.vh : constants shared across Redondo-DSP units
// =============================================================================
`ifndef RDN_DEFS_VH
`define RDN_DEFS_VH

// =============================================================================
// Core data space
// =============================================================================
`define RDN_DMEM_BASE          32'h0000_0000
`define RDN_DMEM_BYTES         32'h0004_0000
`define RDN_MMIO_BASE          32'h4000_0000
`define RDN_MMIO_BYTES         32'h0001_0000

// =============================================================================
// Register space (APB offsets, 20-bit)
// =============================================================================
`define RDN_RB_ADDR_W          20
`define RDN_WIN_CTRL           4'h0
`define RDN_WIN_ERR            4'h1
`define RDN_WIN_CACHE          4'h2
`define RDN_WIN_DMEM_CSR       4'h3
`define RDN_WIN_TDM0           4'h4
`define RDN_WIN_TDM1           4'h5
`define RDN_WIN_TDM2           4'h6
`define RDN_WIN_TDM3           4'h7
`define RDN_WIN_DMA            4'h8
`define RDN_WIN_ASRC           4'h9
`define RDN_APB_DMEM_BASE      20'h4_0000

// =============================================================================
// Error sources (index into the error unit)
// =============================================================================
`define RDN_ERR_SRC_N          16
`define RDN_ERR_SYND_W         8
`define RDN_ERR_L1I_DATA       4'd0
`define RDN_ERR_L1I_TAG        4'd1
`define RDN_ERR_L2_DATA        4'd2
`define RDN_ERR_L2_TAG         4'd3
`define RDN_ERR_L2_BUS         4'd4
`define RDN_ERR_DMEM_LOAD      4'd5
`define RDN_ERR_DMEM_DMA       4'd6
`define RDN_ERR_DMEM_SCRUB     4'd7
`define RDN_ERR_TDM0           4'd8
`define RDN_ERR_TDM1           4'd9
`define RDN_ERR_TDM2           4'd10
`define RDN_ERR_TDM3           4'd11
`define RDN_ERR_DMA            4'd12
`define RDN_ERR_ASRC           4'd13
`define RDN_ERR_CORE           4'd14
`define RDN_ERR_LOCK           4'd15

// =============================================================================
// Interrupt sources
// =============================================================================
`define RDN_IRQ_N              32
`define RDN_IRQ_DMA_LO         0
`define RDN_IRQ_TDM_LO         16
`define RDN_IRQ_ASRC           20
`define RDN_IRQ_WDT            21
`define RDN_IRQ_ERR_CORR       22
`define RDN_IRQ_ERR_UNCORR     23
`define RDN_IRQ_HOST_DOORBELL  24
`define RDN_IRQ_CORE_DOORBELL  25

// =============================================================================
// Instruction cache links
// =============================================================================
`define RDN_L1_REQ_DEMAND      2'd0
`define RDN_L1_REQ_REFETCH     2'd1
`define RDN_L1_REQ_LOCK        2'd2

`define RDN_FILL_GOOD          2'd0
`define RDN_FILL_CORRECTED     2'd1
`define RDN_FILL_POISONED      2'd2
`define RDN_FILL_BUS_ERROR     2'd3

`define RDN_L1_CMD_INV_ALL     3'd0
`define RDN_L1_CMD_INV_LINE    3'd1
`define RDN_L1_CMD_LOCK_LINE   3'd2
`define RDN_L1_CMD_UNLOCK_ALL  3'd3

// =============================================================================
// AXI
// =============================================================================
`define RDN_AXI_ID_W           4
`define RDN_AXI_DATA_W         128
`define RDN_AXI_STRB_W         16
`define RDN_AXI_MAX_OUTSTANDING 8
`define RDN_AXI_RESP_OKAY      2'b00
`define RDN_AXI_RESP_SLVERR    2'b10
`define RDN_AXI_RESP_DECERR    2'b11

// =============================================================================
// Data memory geometry
// =============================================================================
`define RDN_DMEM_BANKS         8
`define RDN_DMEM_WORD_ADDR_W   15
`define RDN_DMEM_BANK_ROWS     4096
`define RDN_DMEM_ROW_W         12
`define RDN_DMEM_ERR_NONE      2'd0
`define RDN_DMEM_ERR_CORR      2'd1
`define RDN_DMEM_ERR_UNCORR    2'd2

// (72,64) Hsiao code: poisoned words carry check bits XOR this mask
`define RDN_POISON_MASK        8'h7F

// =============================================================================
// Syllable fields
// =============================================================================
`define RDN_SYL_STOP           31
`define RDN_SYL_OP             30:26
`define RDN_SYL_RD             25:21
`define RDN_SYL_RA             20:16
`define RDN_SYL_RB             15:11
`define RDN_SYL_FUNC           5:0
`define RDN_SYL_IMM16          15:0
`define RDN_SYL_ACC            25:23
`define RDN_SYL_LS_MODE        20:19
`define RDN_SYL_LS_AREG        18:16
`define RDN_SYL_LS_SIZE        15:13
`define RDN_SYL_LS_IMM         12:0

// =============================================================================
// Major opcodes
// =============================================================================
`define RDN_OP_ALU             5'h00
`define RDN_OP_ADDI            5'h01
`define RDN_OP_ANDI            5'h02
`define RDN_OP_ORI             5'h03
`define RDN_OP_XORI            5'h04
`define RDN_OP_LUI             5'h05
`define RDN_OP_SHIFTI          5'h06
`define RDN_OP_SLTI            5'h07
`define RDN_OP_SLTIU           5'h08
`define RDN_OP_MUL             5'h09
`define RDN_OP_MAC             5'h0A
`define RDN_OP_ACC             5'h0B
`define RDN_OP_LD              5'h10
`define RDN_OP_ST              5'h11
`define RDN_OP_AGU             5'h12
`define RDN_OP_BR              5'h18
`define RDN_OP_J               5'h19
`define RDN_OP_CALL            5'h1A
`define RDN_OP_JR              5'h1B
`define RDN_OP_LOOP            5'h1C
`define RDN_OP_SYS             5'h1D
`define RDN_OP_DIV             5'h1E

// ALU functions (RDN_OP_ALU, and RDN_OP_SHIFTI for the shifts)
`define RDN_ALU_ADD            6'h00
`define RDN_ALU_SUB            6'h01
`define RDN_ALU_ADDS           6'h02
`define RDN_ALU_SUBS           6'h03
`define RDN_ALU_AND            6'h04
`define RDN_ALU_OR             6'h05
`define RDN_ALU_XOR            6'h06
`define RDN_ALU_ANDN           6'h07
`define RDN_ALU_SLL            6'h08
`define RDN_ALU_SRL            6'h09
`define RDN_ALU_SRA            6'h0A
`define RDN_ALU_SLLS           6'h0B
`define RDN_ALU_MIN            6'h0C
`define RDN_ALU_MAX            6'h0D
`define RDN_ALU_MINU           6'h0E
`define RDN_ALU_MAXU           6'h0F
`define RDN_ALU_ABS            6'h10
`define RDN_ALU_NEGS           6'h11
`define RDN_ALU_CLS            6'h12
`define RDN_ALU_SLT            6'h13
`define RDN_ALU_SLTU           6'h14
`define RDN_ALU_SEQ            6'h15
`define RDN_ALU_SNE            6'h16

// Multiply functions (RDN_OP_MUL)
`define RDN_MUL_MUL            6'h00
`define RDN_MUL_MULH           6'h01
`define RDN_MUL_MULHU          6'h02
`define RDN_MUL_MULQ           6'h03

// MAC flags (RDN_OP_MAC, bits 5:0)
`define RDN_MAC_SUB            0
`define RDN_MAC_FRAC           1
`define RDN_MAC_SET            2
`define RDN_MAC_DUAL           3
`define RDN_MAC_SAT            4
`define RDN_MAC_UNS            5

// Accumulator functions (RDN_OP_ACC, bits 3:0)
`define RDN_ACC_CLR            4'h0
`define RDN_ACC_EXT            4'h1
`define RDN_ACC_MOVLO          4'h2
`define RDN_ACC_MOVHI          4'h3
`define RDN_ACC_MOVG           4'h4
`define RDN_ACC_SETLO          4'h5
`define RDN_ACC_SETHI          4'h6
`define RDN_ACC_SETG           4'h7

// Load and store sizes
`define RDN_LS_B               3'b000
`define RDN_LS_BU              3'b001
`define RDN_LS_H               3'b010
`define RDN_LS_HU              3'b011
`define RDN_LS_W               3'b100
`define RDN_LS_D               3'b101

// Address modes
`define RDN_AM_OFFSET          2'b00
`define RDN_AM_POSTINC         2'b01
`define RDN_AM_CIRC            2'b10
`define RDN_AM_BITREV          2'b11

// Address-register kinds (RDN_OP_AGU bits 20:19)
`define RDN_AREG_P             2'b00
`define RDN_AREG_M             2'b01
`define RDN_AREG_B             2'b10
`define RDN_AREG_L             2'b11

// Address-register functions (RDN_OP_AGU bits 1:0)
`define RDN_AGU_MOVAR          2'd0
`define RDN_AGU_MOVRA          2'd1
`define RDN_AGU_AADDI          2'd2

// Branch conditions (RDN_OP_BR bits 15:13)
`define RDN_BR_EQ              3'b000
`define RDN_BR_NE              3'b001
`define RDN_BR_LT              3'b010
`define RDN_BR_GE              3'b011
`define RDN_BR_LTU             3'b100
`define RDN_BR_GEU             3'b101

// Jump-register functions (RDN_OP_JR bits 1:0)
`define RDN_JR_JR              2'd0
`define RDN_JR_CALLR           2'd1
`define RDN_JR_RETI            2'd2

// System functions (RDN_OP_SYS bits 3:0)
`define RDN_SYS_NOP            4'h0
`define RDN_SYS_TRAP           4'h1
`define RDN_SYS_WAIT           4'h2
`define RDN_SYS_BARRIER        4'h3
`define RDN_SYS_MFSR           4'h4
`define RDN_SYS_MTSR           4'h5
`define RDN_SYS_EI             4'h6
`define RDN_SYS_DI             4'h7

// Divide functions (RDN_OP_DIV bits 2:0)
`define RDN_DIV_DIV            3'd0
`define RDN_DIV_DIVU           3'd1
`define RDN_DIV_REM            3'd2
`define RDN_DIV_REMU           3'd3
`define RDN_DIV_SQRT           3'd4

// =============================================================================
// System registers
// =============================================================================
`define RDN_SR_STATUS          5'd0
`define RDN_SR_EPC             5'd1
`define RDN_SR_CAUSE           5'd2
`define RDN_SR_BADADDR         5'd3
`define RDN_SR_EVEC            5'd4
`define RDN_SR_CYCLE           5'd5
`define RDN_SR_BUNDLES         5'd6
`define RDN_SR_MACS            5'd7
`define RDN_SR_LS0             5'd8
`define RDN_SR_LE0             5'd9
`define RDN_SR_LC0             5'd10
`define RDN_SR_LS1             5'd11
`define RDN_SR_LE1             5'd12
`define RDN_SR_LC1             5'd13
`define RDN_SR_ID              5'd14

// =============================================================================
// Exception causes
// =============================================================================
`define RDN_CAUSE_NONE         5'd0
`define RDN_CAUSE_ILLEGAL      5'd1
`define RDN_CAUSE_BUNDLE       5'd2
`define RDN_CAUSE_FETCH_BUS    5'd3
`define RDN_CAUSE_FETCH_MC     5'd4
`define RDN_CAUSE_MISALIGN     5'd5
`define RDN_CAUSE_ACCESS       5'd6
`define RDN_CAUSE_DATA_MC      5'd7
`define RDN_CAUSE_MMIO         5'd8
`define RDN_CAUSE_TRAP         5'd9
`define RDN_CAUSE_IRQ          5'd16

// =============================================================================
// Zero-overhead loop state {LC1, LE1, LS1, LC0, LE0, LS0}
// =============================================================================
`define RDN_LOOP_ST_W          192
`define RDN_LOOP_LS0           31:0
`define RDN_LOOP_LE0           63:32
`define RDN_LOOP_LC0           95:64
`define RDN_LOOP_LS1           127:96
`define RDN_LOOP_LE1           159:128
`define RDN_LOOP_LC1           191:160

`endif
