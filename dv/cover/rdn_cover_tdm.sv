// =============================================================================
// rdn_cover_tdm.sv : cover points of the TDM port modes and resyncs
// =============================================================================
`include "rdn_tdm_regs.vh"

module rdn_cover_tdm (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       running,
    input logic                       frame_event,
    input logic [`RDN_TDM_CFG_W-1:0] cfg,
    input logic                       sync_lost_event,
    input logic                       clk_lost_event,
    input logic                       reset_request
);

  // ===========================================================================
  // Modes of the frames moved
  // ===========================================================================
  covergroup cg_tdm_mode with function sample (bit master, bit i2s, bit [1:0] slot_w);
    cp_role : coverpoint master {
      bins slave = {1'b0};
      bins master = {1'b1};
    }
    cp_format : coverpoint i2s {
      bins tdm = {1'b0};
      bins i2s = {1'b1};
    }
    cp_width : coverpoint slot_w {
      bins w16 = {`RDN_TDM_SLOT_W16};
      bins w24 = {`RDN_TDM_SLOT_W24};
      bins w32 = {`RDN_TDM_SLOT_W32};
    }
    x_role_format : cross cp_role, cp_format;
    x_role_width : cross cp_role, cp_width;
  endgroup

  cg_tdm_mode u_mode = new;

  always @(posedge clk) begin
    if (rst_n && running && frame_event) begin
      u_mode.sample(cfg[`RDN_TDM_CFG_MASTER], cfg[`RDN_TDM_CFG_I2S], cfg[`RDN_TDM_CFG_SLOT_W]);
    end
  end

  // ===========================================================================
  // Frames again after a timeout
  // ===========================================================================
  logic lost_pending;
  logic clk_lost_pending;

  always @(posedge clk) begin
    if (!rst_n) begin
      lost_pending     <= 1'b0;
      clk_lost_pending <= 1'b0;
    end else begin
      if (sync_lost_event) lost_pending <= 1'b1;
      else if (frame_event) lost_pending <= 1'b0;
      if (clk_lost_event) clk_lost_pending <= 1'b1;
      else if (frame_event) clk_lost_pending <= 1'b0;
    end
  end

  default clocking @(posedge clk); endclocking
  default disable iff (!rst_n);

  c_tdm_resync_lost     : cover property (lost_pending && frame_event);
  c_tdm_resync_clk_lost : cover property (clk_lost_pending && frame_event);
  c_reset_tdm_port      : cover property (running && reset_request);

endmodule

bind rdn_tdm_core rdn_cover_tdm u_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .running        (running_reg),
    .frame_event    (frame_event),
    .cfg            (cfg_reg),
    .sync_lost_event(sync_lost_event),
    .clk_lost_event (clk_lost_event),
    .reset_request  (ctrl_reset_reg)
);

// A slave port locks again after its FSYNC was missing or late (no edge at
// the expected bit) or came early.
module rdn_cover_tdm_serial (
    input logic sclk,
    input logic srst_n,
    input logic sync_miss,
    input logic sync_early,
    input logic locked
);

  logic missed;
  logic early;

  always @(posedge sclk) begin
    if (!srst_n) begin
      missed <= 1'b0;
      early  <= 1'b0;
    end else if (sync_miss) begin
      missed <= 1'b1;
      early  <= 1'b0;
    end else if (sync_early) begin
      missed <= 1'b0;
      early  <= 1'b1;
    end else if (locked) begin
      missed <= 1'b0;
      early  <= 1'b0;
    end
  end

  c_tdm_resync_missing : cover property (@(posedge sclk) disable iff (!srst_n) missed && locked);
  c_tdm_resync_early   : cover property (@(posedge sclk) disable iff (!srst_n) early && locked);

endmodule

bind rdn_tdm_serial rdn_cover_tdm_serial u_cover (
    .sclk      (sclk),
    .srst_n    (srst_n),
    .sync_miss (sync_miss),
    .sync_early(sync_early),
    .locked    (passing)
);
