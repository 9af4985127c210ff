// =============================================================================
// rdn_asrc_regs.v : converter register window, status and errors
// =============================================================================
`include "rdn_asrc_regs.vh"

module rdn_asrc_regs #(
    parameter [3:0]   WINDOW   = 4'h9,
    parameter integer CHANNELS = 16
) (
    input wire clk,
    input wire rst_n,

    // register bus
    input  wire        rb_req,
    input  wire        rb_write,
    input  wire [19:0] rb_addr,
    input  wire [31:0] rb_wdata,
    input  wire [ 3:0] rb_wstrb,
    output reg         rb_ack,
    output reg  [31:0] rb_rdata,
    output reg         rb_err,

    // configuration
    output wire [  3:0] gen_en,
    output wire [127:0] gen_period,
    output wire [  7:0] cfg_lock_count,
    output wire [  4:0] cfg_lock_sh,
    output wire [  4:0] cfg_unlock_sh,
    output wire [  4:0] cfg_kp_acq,
    output wire [  4:0] cfg_ki_acq,
    output wire [  4:0] cfg_kp_trk,
    output wire [  4:0] cfg_ki_trk,
    output wire [ 16:0] cfg_step,

    // channel control
    output wire [  CHANNELS-1:0] ch_active,
    output reg  [  CHANNELS-1:0] ch_clear_req,
    output wire [CHANNELS*3-1:0] ch_in_src,
    output wire [CHANNELS*3-1:0] ch_out_src,
    input  wire [  CHANNELS-1:0] ch_clearing,

    // channel state
    input wire [ CHANNELS*3-1:0] ch_state,
    input wire [   CHANNELS-1:0] ch_form,
    input wire [CHANNELS*32-1:0] ch_ratio,
    input wire [CHANNELS*32-1:0] ch_phase,
    input wire [CHANNELS*16-1:0] ch_gain,

    // status events
    input wire                proc_status_valid,
    input wire [         3:0] proc_status_channel,
    input wire [         7:0] proc_status_bits,
    input wire [CHANNELS-1:0] evt_ovf,
    input wire [CHANNELS-1:0] out_ovf,
    input wire [CHANNELS-1:0] out_pushed,
    input wire [         1:0] lane_mult,

    // storage errors: input FIFO, lane 0, lane 1, output FIFO
    input  wire [ 3:0] par_valid,
    input  wire [ 3:0] par_corr,
    input  wire [27:0] par_synd,
    input  wire [ 1:0] par_half,
    input  wire [47:0] par_addr,
    output wire [ 3:0] par_ready,

    // error event and interrupt
    output reg        err_valid,
    output reg        err_uncorr,
    output reg [ 7:0] err_synd,
    output reg [31:0] err_addr,
    output reg        irq
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam integer GENS = `RDN_ASRC_GENS;
  localparam integer EVENTS = 8;

  // ===========================================================================
  // Decode
  // ===========================================================================
  wire hit = rb_req && (rb_addr[19:16] == 4'h0) && (rb_addr[15:12] == WINDOW) && !rb_ack;
  wire [11:0] offset = rb_addr[11:0];
  /* verilator lint_off UNUSEDSIGNAL */
  // bits 11:9 are zero inside the channel blocks
  wire [11:0] ch_rel = offset - `RDN_ASRC_CH_BASE;
  /* verilator lint_on UNUSEDSIGNAL */
  wire in_channels = (offset >= `RDN_ASRC_CH_BASE) && (offset < `RDN_ASRC_CH_END);
  wire [3:0] sel = ch_rel[8:5];
  wire [4:0] sel_reg = ch_rel[4:0];

  // byte-strobe mask for read-write fields
  wire [31:0] strobe_mask = {{8{rb_wstrb[3]}}, {8{rb_wstrb[2]}}, {8{rb_wstrb[1]}}, {8{rb_wstrb[0]}}};


  // ===========================================================================
  // Global registers
  // ===========================================================================
  reg [ 3:0] gen_en_reg;
  reg [31:0] lock_cfg_reg;
  reg [31:0] gain_cfg_reg;
  reg [16:0] step_reg;
  reg [31:0] period_reg     [0:GENS-1];
  reg [31:0] lane_busy0_reg;
  reg [31:0] lane_busy1_reg;
  reg [31:0] cycles_reg;
  reg [15:0] par_cnt_reg;

  // ===========================================================================
  // Channel registers
  // ===========================================================================
  reg [CHANNELS-1:0] enable_reg;
  reg [CHANNELS-1:0] reset_reg;
  reg [         2:0] in_src_reg    [0:CHANNELS-1];
  reg [         2:0] out_src_reg   [0:CHANNELS-1];
  reg [  EVENTS-1:0] events_reg    [0:CHANNELS-1];
  reg [  EVENTS-1:0] irq_en_reg    [0:CHANNELS-1];
  reg [        15:0] unlocks_reg   [0:CHANNELS-1];
  reg [        15:0] slips_reg     [0:CHANNELS-1];
  reg [        31:0] samples_reg   [0:CHANNELS-1];

  reg  [CHANNELS-1:0] summary;
  wire ch_blocked = reset_reg[sel] || ch_clearing[sel];

  // ===========================================================================
  // Access check and read data
  // ===========================================================================
  reg        known;
  reg [31:0] read_value;

  always @* begin
    known      = 1'b1;
    read_value = 32'd0;
    if (in_channels) begin
      case (sel_reg)
        `RDN_ASRC_CH_CTRL: begin
          read_value[`RDN_ASRC_CTRL_ENABLE]  = enable_reg[sel];
          read_value[`RDN_ASRC_CTRL_RESET]   = reset_reg[sel] || ch_clearing[sel];
          read_value[`RDN_ASRC_CTRL_IN_SRC]  = in_src_reg[sel];
          read_value[`RDN_ASRC_CTRL_OUT_SRC] = out_src_reg[sel];
        end
        `RDN_ASRC_CH_STATUS: begin
          read_value[`RDN_ASRC_ST_LOCKED] = ch_state[sel*3+:3] == `RDN_ASRC_LOCKED;
          read_value[`RDN_ASRC_ST_FORM]   = ch_form[sel];
          read_value[`RDN_ASRC_ST_MUTED]  = ch_gain[sel*16+:16] == 16'd0;
          read_value[`RDN_ASRC_ST_STATE]  = ch_state[sel*3+:3];
          read_value[15:8]                = events_reg[sel];
        end
        `RDN_ASRC_CH_IRQ_EN:  read_value[15:8] = irq_en_reg[sel];
        `RDN_ASRC_CH_RATIO:   read_value = ch_ratio[sel*32+:32];
        `RDN_ASRC_CH_PHASE:   read_value = ch_phase[sel*32+:32];
        `RDN_ASRC_CH_GAIN:    read_value = {16'd0, ch_gain[sel*16+:16]};
        `RDN_ASRC_CH_COUNT:   read_value = {slips_reg[sel], unlocks_reg[sel]};
        `RDN_ASRC_CH_SAMPLES: read_value = samples_reg[sel];
        default:              known = 1'b0;
      endcase
    end else begin
      case (offset)
        `RDN_ASRC_CTRL:              read_value = {28'd0, gen_en_reg};
        `RDN_ASRC_LOCK_CFG:          read_value = lock_cfg_reg;
        `RDN_ASRC_GAIN_CFG:          read_value = gain_cfg_reg;
        `RDN_ASRC_RAMP_CFG:          read_value = {15'd0, step_reg};
        `RDN_ASRC_GEN_PERIOD:        read_value = period_reg[0];
        `RDN_ASRC_GEN_PERIOD + 12'h4: read_value = period_reg[1];
        `RDN_ASRC_GEN_PERIOD + 12'h8: read_value = period_reg[2];
        `RDN_ASRC_GEN_PERIOD + 12'hC: read_value = period_reg[3];
        `RDN_ASRC_LANE_BUSY0:        read_value = lane_busy0_reg;
        `RDN_ASRC_LANE_BUSY1:        read_value = lane_busy1_reg;
        `RDN_ASRC_CYCLES:            read_value = cycles_reg;
        `RDN_ASRC_IRQ_SUMMARY:       read_value = {16'd0, summary};
        `RDN_ASRC_PAR_CNT:           read_value = {16'd0, par_cnt_reg};
        default:                     known = 1'b0;
      endcase
    end
  end

  // read-write fields take the strobed bytes over their current value
  wire [31:0] merged = (read_value & ~strobe_mask) | (rb_wdata & strobe_mask);

  wire access_err = !known || (in_channels && (sel_reg != `RDN_ASRC_CH_CTRL) && ch_blocked);
  wire write_ok = hit && rb_write && !access_err;
  wire global_write = write_ok && !in_channels;
  wire channel_write = write_ok && in_channels;

  always @(posedge clk) begin
    if (!rst_n) begin
      rb_ack   <= 1'b0;
      rb_err   <= 1'b0;
      rb_rdata <= 32'd0;
    end else begin
      rb_ack   <= hit;
      rb_err   <= hit && access_err;
      rb_rdata <= (hit && !rb_write && !access_err) ? read_value : 32'd0;
    end
  end

  // ===========================================================================
  // Storage error log, input FIFO first
  // ===========================================================================
  reg [1:0] par_pick;
  always @* begin
    casez (par_valid)
      4'b???1: par_pick = 2'd0;
      4'b??10: par_pick = 2'd1;
      4'b?100: par_pick = 2'd2;
      default: par_pick = 2'd3;
    endcase
  end

  wire par_any = |par_valid;
  wire [11:0] par_pick_addr = par_addr[par_pick*12+:12];
  wire [3:0] par_channel = par_pick_addr[11:8];
  wire par_pick_corr = par_corr[par_pick];
  wire [6:0] par_pick_synd = par_synd[par_pick*7+:7];
  wire par_uncorr = par_any && !par_pick_corr;
  assign par_ready = par_any ? (4'd1 << par_pick) : 4'd0;

  reg [7:0] par_code;
  always @* begin
    case (par_pick)
      2'd0:    par_code = `RDN_ASRC_SYND_IN;
      2'd3:    par_code = `RDN_ASRC_SYND_OUT;
      default: par_code = par_half[par_pick[1]] ? `RDN_ASRC_SYND_HALF : `RDN_ASRC_SYND_BUF;
    endcase
  end

  // a corrected error logs its syndrome, and its storage in address bits 14:12
  wire [ 7:0] log_synd = par_pick_corr ? {1'b0, par_pick_synd} : par_code;
  wire [31:0] log_addr = par_pick_corr ? {17'd0, par_code[2:0], par_pick_addr} :
      {20'd0, par_pick_addr};

  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid  <= 1'b0;
      err_uncorr <= 1'b0;
      err_synd   <= 8'd0;
      err_addr   <= 32'd0;
    end else begin
      err_valid  <= par_any;
      err_uncorr <= par_uncorr;
      err_synd   <= par_any ? log_synd : 8'd0;
      err_addr   <= par_any ? log_addr : 32'd0;
    end
  end

  // ===========================================================================
  // Channel events and counters
  // ===========================================================================
  reg [EVENTS-1:0] event_set[0:CHANNELS-1];
  reg [1:0] slip_add[0:CHANNELS-1];
  reg [CHANNELS-1:0] irq_hit;
  integer ch;

  always @* begin
    for (ch = 0; ch < CHANNELS; ch = ch + 1) begin
      event_set[ch] = {EVENTS{1'b0}};
      if (proc_status_valid && (proc_status_channel == ch[3:0])) begin
        event_set[ch] = proc_status_bits;
      end
      event_set[ch][`RDN_ASRC_EV_EVT_OVF] = event_set[ch][`RDN_ASRC_EV_EVT_OVF] || evt_ovf[ch];
      event_set[ch][`RDN_ASRC_EV_OUT_OVF] = event_set[ch][`RDN_ASRC_EV_OUT_OVF] || out_ovf[ch];
      event_set[ch][`RDN_ASRC_EV_PAR_ERR] = event_set[ch][`RDN_ASRC_EV_PAR_ERR] ||
          (par_uncorr && (par_channel == ch[3:0]));
      slip_add[ch] = {1'b0, event_set[ch][`RDN_ASRC_EV_IN_UNF]} +
          {1'b0, out_ovf[ch]} + {1'b0, evt_ovf[ch]};
      summary[ch] = |(events_reg[ch] & irq_en_reg[ch]);
      irq_hit[ch] = |(event_set[ch] & irq_en_reg[ch]);
    end
  end

  // ===========================================================================
  // Register writes and counting
  // ===========================================================================
  integer gen;

  always @(posedge clk) begin
    if (!rst_n) begin
      gen_en_reg     <= 4'd0;
      lock_cfg_reg   <= `RDN_ASRC_LOCK_CFG_RESET;
      gain_cfg_reg   <= `RDN_ASRC_GAIN_CFG_RESET;
      step_reg       <= `RDN_ASRC_STEP_RESET;
      lane_busy0_reg <= 32'd0;
      lane_busy1_reg <= 32'd0;
      cycles_reg     <= 32'd0;
      par_cnt_reg    <= 16'd0;
      enable_reg     <= {CHANNELS{1'b0}};
      reset_reg      <= {CHANNELS{1'b0}};
      ch_clear_req   <= {CHANNELS{1'b0}};
      irq            <= 1'b0;
      for (gen = 0; gen < GENS; gen = gen + 1) begin
        period_reg[gen] <= 32'd0;
      end
      for (ch = 0; ch < CHANNELS; ch = ch + 1) begin
        in_src_reg[ch]  <= 3'd0;
        out_src_reg[ch] <= 3'd0;
        events_reg[ch]  <= {EVENTS{1'b0}};
        irq_en_reg[ch]  <= {EVENTS{1'b0}};
        unlocks_reg[ch] <= 16'd0;
        slips_reg[ch]   <= 16'd0;
        samples_reg[ch] <= 32'd0;
      end
    end else begin
      irq          <= |irq_hit;
      ch_clear_req <= {CHANNELS{1'b0}};

      // free-running measurements
      cycles_reg     <= cycles_reg + 32'd1;
      lane_busy0_reg <= lane_busy0_reg + {31'd0, lane_mult[0]};
      lane_busy1_reg <= lane_busy1_reg + {31'd0, lane_mult[1]};
      if (par_uncorr && (par_cnt_reg != 16'hFFFF)) begin
        par_cnt_reg <= par_cnt_reg + 16'd1;
      end

      // channel events and counters
      for (ch = 0; ch < CHANNELS; ch = ch + 1) begin
        events_reg[ch] <= events_reg[ch] | event_set[ch];
        if (event_set[ch][`RDN_ASRC_EV_UNLOCK] && (unlocks_reg[ch] != 16'hFFFF)) begin
          unlocks_reg[ch] <= unlocks_reg[ch] + 16'd1;
        end
        if ({1'b0, slips_reg[ch]} + {15'd0, slip_add[ch]} > 17'h0FFFF) begin
          slips_reg[ch] <= 16'hFFFF;
        end else begin
          slips_reg[ch] <= slips_reg[ch] + {14'd0, slip_add[ch]};
        end
        samples_reg[ch] <= samples_reg[ch] + {31'd0, out_pushed[ch]};
      end

      // global writes
      if (global_write) begin
        case (offset)
          `RDN_ASRC_CTRL:              gen_en_reg <= merged[3:0];
          `RDN_ASRC_LOCK_CFG:          lock_cfg_reg <= merged & 32'h001F_1FFF;
          `RDN_ASRC_GAIN_CFG:          gain_cfg_reg <= merged & 32'h1F1F_1F1F;
          `RDN_ASRC_RAMP_CFG:          step_reg <= merged[16:0];
          `RDN_ASRC_GEN_PERIOD:        period_reg[0] <= merged;
          `RDN_ASRC_GEN_PERIOD + 12'h4: period_reg[1] <= merged;
          `RDN_ASRC_GEN_PERIOD + 12'h8: period_reg[2] <= merged;
          `RDN_ASRC_GEN_PERIOD + 12'hC: period_reg[3] <= merged;
          `RDN_ASRC_LANE_BUSY0: lane_busy0_reg <= 32'd0;
          `RDN_ASRC_LANE_BUSY1: lane_busy1_reg <= 32'd0;
          `RDN_ASRC_CYCLES: cycles_reg <= 32'd0;
          `RDN_ASRC_PAR_CNT: par_cnt_reg <= 16'd0;
          default: par_cnt_reg <= par_cnt_reg;
        endcase
      end

      // channel writes
      if (channel_write) begin
        case (sel_reg)
          `RDN_ASRC_CH_CTRL: begin
            if (rb_wstrb[0]) begin
              enable_reg[sel] <= rb_wdata[`RDN_ASRC_CTRL_ENABLE];
              reset_reg[sel]  <= rb_wdata[`RDN_ASRC_CTRL_RESET];
              in_src_reg[sel] <= rb_wdata[`RDN_ASRC_CTRL_IN_SRC];
              ch_clear_req[sel] <=
                  (rb_wdata[`RDN_ASRC_CTRL_ENABLE] && !enable_reg[sel] &&
                   !rb_wdata[`RDN_ASRC_CTRL_RESET]) ||
                  (!rb_wdata[`RDN_ASRC_CTRL_RESET] && reset_reg[sel]);
            end
            if (rb_wstrb[1]) begin
              out_src_reg[sel] <= rb_wdata[`RDN_ASRC_CTRL_OUT_SRC];
            end
          end
          `RDN_ASRC_CH_STATUS: begin
            events_reg[sel] <= (events_reg[sel] & ~rb_wdata[15:8]) | event_set[sel];
          end
          `RDN_ASRC_CH_IRQ_EN: begin
            if (rb_wstrb[1]) begin
              irq_en_reg[sel] <= rb_wdata[15:8];
            end
          end
          `RDN_ASRC_CH_COUNT: begin
            unlocks_reg[sel] <= 16'd0;
            slips_reg[sel]   <= 16'd0;
          end
          `RDN_ASRC_CH_SAMPLES: samples_reg[sel] <= 32'd0;
          default: samples_reg[sel] <= samples_reg[sel];
        endcase
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  genvar view;
  generate
    for (view = 0; view < CHANNELS; view = view + 1) begin : g_view
      assign ch_active[view] = enable_reg[view] && !reset_reg[view];
      assign ch_in_src[view*3+:3] = in_src_reg[view];
      assign ch_out_src[view*3+:3] = out_src_reg[view];
    end
    for (view = 0; view < GENS; view = view + 1) begin : g_gen
      assign gen_period[view*32+:32] = period_reg[view];
    end
  endgenerate

  assign gen_en         = gen_en_reg;
  assign cfg_lock_count = lock_cfg_reg[`RDN_ASRC_LOCK_COUNT];
  assign cfg_lock_sh    = lock_cfg_reg[`RDN_ASRC_LOCK_SH];
  assign cfg_unlock_sh  = lock_cfg_reg[`RDN_ASRC_UNLOCK_SH];
  assign cfg_kp_acq     = gain_cfg_reg[`RDN_ASRC_KP_ACQ];
  assign cfg_ki_acq     = gain_cfg_reg[`RDN_ASRC_KI_ACQ];
  assign cfg_kp_trk     = gain_cfg_reg[`RDN_ASRC_KP_TRK];
  assign cfg_ki_trk     = gain_cfg_reg[`RDN_ASRC_KI_TRK];
  assign cfg_step       = step_reg;

endmodule
