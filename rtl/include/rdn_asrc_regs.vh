// =============================================================================
// rdn_asrc_regs.vh : converter registers, states and constants
// =============================================================================
`ifndef RDN_ASRC_REGS_VH
`define RDN_ASRC_REGS_VH

// =============================================================================
// Geometry
// =============================================================================
`define RDN_ASRC_CHANNELS      16
`define RDN_ASRC_GROUPS        4
`define RDN_ASRC_GENS          4
`define RDN_ASRC_DEPTH         64
`define RDN_ASRC_FIFO          4
`define RDN_ASRC_TAPS          12
`define RDN_ASRC_HB_TAPS       80
`define RDN_ASRC_HB_MID        39
`define RDN_ASRC_FILL          7'd90
`define RDN_ASRC_BRANCHES      6
`define RDN_ASRC_DELAY         5
`define RDN_ASRC_LAG           10
`define RDN_ASRC_UNITY         16'd32768
`define RDN_ASRC_S_MIN         34'h0_4000_0000
`define RDN_ASRC_S_MAX         34'h1_0147_AE14

// =============================================================================
// Global registers
// =============================================================================
`define RDN_ASRC_CTRL          12'h000
`define RDN_ASRC_LOCK_CFG      12'h004
`define RDN_ASRC_GAIN_CFG      12'h008
`define RDN_ASRC_RAMP_CFG      12'h00C
`define RDN_ASRC_GEN_PERIOD    12'h010
`define RDN_ASRC_LANE_BUSY0    12'h020
`define RDN_ASRC_LANE_BUSY1    12'h024
`define RDN_ASRC_CYCLES        12'h028
`define RDN_ASRC_IRQ_SUMMARY   12'h02C
`define RDN_ASRC_PAR_CNT       12'h030

`define RDN_ASRC_LOCK_CFG_RESET 32'h0004_0A40
`define RDN_ASRC_GAIN_CFG_RESET 32'h1008_0602
`define RDN_ASRC_STEP_RESET    17'h0_0100

// LOCK_CFG
`define RDN_ASRC_LOCK_COUNT    7:0
`define RDN_ASRC_LOCK_SH       12:8
`define RDN_ASRC_UNLOCK_SH     20:16
// GAIN_CFG
`define RDN_ASRC_KP_ACQ        4:0
`define RDN_ASRC_KI_ACQ        12:8
`define RDN_ASRC_KP_TRK        20:16
`define RDN_ASRC_KI_TRK        28:24
// RAMP_CFG
`define RDN_ASRC_STEP          16:0

// =============================================================================
// Channel registers, at RDN_ASRC_CH_BASE + channel * RDN_ASRC_CH_STRIDE
// =============================================================================
`define RDN_ASRC_CH_BASE       12'h100
`define RDN_ASRC_CH_STRIDE     12'h020
`define RDN_ASRC_CH_END        12'h300
`define RDN_ASRC_CH_CTRL       5'h00
`define RDN_ASRC_CH_STATUS     5'h04
`define RDN_ASRC_CH_IRQ_EN     5'h08
`define RDN_ASRC_CH_RATIO      5'h0C
`define RDN_ASRC_CH_PHASE      5'h10
`define RDN_ASRC_CH_GAIN       5'h14
`define RDN_ASRC_CH_COUNT      5'h18
`define RDN_ASRC_CH_SAMPLES    5'h1C

// CH_CTRL
`define RDN_ASRC_CTRL_ENABLE   0
`define RDN_ASRC_CTRL_RESET    1
`define RDN_ASRC_CTRL_IN_SRC   6:4
`define RDN_ASRC_CTRL_OUT_SRC  10:8

// CH_STATUS
`define RDN_ASRC_ST_LOCKED     0
`define RDN_ASRC_ST_FORM       1
`define RDN_ASRC_ST_MUTED      2
`define RDN_ASRC_ST_STATE      6:4
`define RDN_ASRC_ST_LOCK       8
`define RDN_ASRC_ST_UNLOCK     9
`define RDN_ASRC_ST_PAR_ERR    10
`define RDN_ASRC_ST_IN_UNF     11
`define RDN_ASRC_ST_OUT_OVF    12
`define RDN_ASRC_ST_EVT_OVF    13
`define RDN_ASRC_ST_RANGE      14
`define RDN_ASRC_ST_LOSS       15

// event bits 15:8 as an eight-bit vector
`define RDN_ASRC_EV_LOCK       0
`define RDN_ASRC_EV_UNLOCK     1
`define RDN_ASRC_EV_PAR_ERR    2
`define RDN_ASRC_EV_IN_UNF     3
`define RDN_ASRC_EV_OUT_OVF    4
`define RDN_ASRC_EV_EVT_OVF    5
`define RDN_ASRC_EV_RANGE      6
`define RDN_ASRC_EV_LOSS       7

// =============================================================================
// Channel states
// =============================================================================
`define RDN_ASRC_WAIT          3'd0
`define RDN_ASRC_ACQ           3'd1
`define RDN_ASRC_LOCKED        3'd2
`define RDN_ASRC_MUTE          3'd3
`define RDN_ASRC_HOLD          3'd4

// =============================================================================
// Jobs, storage codes and the known-bad check mask
// =============================================================================
`define RDN_ASRC_JOB_DIRECT    2'd0
`define RDN_ASRC_JOB_SPREAD    2'd1
`define RDN_ASRC_JOB_EMIT      2'd2
`define RDN_ASRC_JOB_HALF      2'd3

`define RDN_ASRC_SYND_BUF      8'h01
`define RDN_ASRC_SYND_IN       8'h02
`define RDN_ASRC_SYND_OUT      8'h03
`define RDN_ASRC_SYND_HALF     8'h04

// Check bits of a known-bad entry are inverted. A single flip on top of the
// mask still decodes as a double-bit error, which a weight-2 mask would not.
`define RDN_ASRC_BAD_MASK      7'h7F

`endif
