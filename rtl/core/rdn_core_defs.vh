// =============================================================================
// rdn_core_defs.vh : constants private to the execution core
// =============================================================================
`ifndef RDN_CORE_DEFS_VH
`define RDN_CORE_DEFS_VH

// =============================================================================
// Port counts
// =============================================================================
`define RDN_CORE_SLOTS         4
`define RDN_CORE_LS_SLOTS      2
`define RDN_CORE_GPR_SRC       8
`define RDN_CORE_GPR_WP        6
`define RDN_CORE_ACC_WP        2
`define RDN_CORE_AREG_WP       2
`define RDN_CORE_BYP_STAGES    4

// =============================================================================
// Register widths
// =============================================================================
`define RDN_GPR_W              32
`define RDN_GPR_IDX_W          5
`define RDN_ACC_W              72
`define RDN_ACC_IDX_W          3
`define RDN_AREG_IDX_W         5
`define RDN_CAUSE_W            5

// =============================================================================
// Result classes: the stage whose output first holds the result
// =============================================================================
`define RDN_CLS_W              2
`define RDN_CLS_EX1            2'd0
`define RDN_CLS_EX2            2'd1
`define RDN_CLS_EX3            2'd2
`define RDN_CLS_LATE           2'd3

// GPR write ports of a bundle, by slot
`define RDN_WP_SLOT0           0
`define RDN_WP_SLOT1           1
`define RDN_WP_SLOT2_LO        2
`define RDN_WP_SLOT2_HI        3
`define RDN_WP_SLOT3_LO        4
`define RDN_WP_SLOT3_HI        5

`endif
