// =============================================================================
// rdn_asrc_buf.v : converter sample buffer and its port arbiter
// =============================================================================

module rdn_asrc_buf #(
    parameter integer ENTRY_W = 47,
    parameter integer ADDR_W  = 10
) (
    input wire clk,

    // event processor writes: history and clearing, never refused
    input wire               proc_wr_en,
    input wire [ADDR_W-1:0]  proc_wr_addr,
    input wire [ENTRY_W-1:0] proc_wr_data,

    // lane 0
    input  wire               lane0_rd_req,
    input  wire [ ADDR_W-1:0] lane0_rd_addr,
    output wire               lane0_rd_gnt,
    input  wire               lane0_wr_req,
    input  wire [ ADDR_W-1:0] lane0_wr_addr,
    input  wire [ENTRY_W-1:0] lane0_wr_data,
    output wire               lane0_wr_gnt,

    // lane 1
    input  wire               lane1_rd_req,
    input  wire [ ADDR_W-1:0] lane1_rd_addr,
    output wire               lane1_rd_gnt,
    input  wire               lane1_wr_req,
    input  wire [ ADDR_W-1:0] lane1_wr_addr,
    input  wire [ENTRY_W-1:0] lane1_wr_data,
    output wire               lane1_wr_gnt,

    // read data, the cycle after a grant
    output wire [ENTRY_W-1:0] rd_data
);

  // ===========================================================================
  // Read port: lane 0 first
  // ===========================================================================
  assign lane0_rd_gnt = lane0_rd_req;
  assign lane1_rd_gnt = lane1_rd_req && !lane0_rd_req;

  wire              rd_en = lane0_rd_req || lane1_rd_req;
  wire [ADDR_W-1:0] rd_addr = lane0_rd_req ? lane0_rd_addr : lane1_rd_addr;

  // ===========================================================================
  // Write port: processor, then lane 0, then lane 1
  // ===========================================================================
  assign lane0_wr_gnt = lane0_wr_req && !proc_wr_en;
  assign lane1_wr_gnt = lane1_wr_req && !proc_wr_en && !lane0_wr_req;

  wire wr_en = proc_wr_en || lane0_wr_req || lane1_wr_req;
  wire [ADDR_W-1:0] wr_addr = proc_wr_en ? proc_wr_addr :
      lane0_wr_req ? lane0_wr_addr : lane1_wr_addr;
  wire [ENTRY_W-1:0] wr_data = proc_wr_en ? proc_wr_data :
      lane0_wr_req ? lane0_wr_data : lane1_wr_data;

  // ===========================================================================
  // Storage
  // ===========================================================================
  rdn_ram_1r1w #(
      .DEPTH (1 << ADDR_W),
      .WIDTH (ENTRY_W),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
  );

endmodule
