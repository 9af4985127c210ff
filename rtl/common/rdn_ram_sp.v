// =============================================================================
// rdn_ram_sp.v : one-port RAM wrapper, macros or flops
// =============================================================================

module rdn_ram_sp #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 32,
    parameter ADDR_W = 8
) (
    input               clk,
    input               en,
    input               we,
    input  [ADDR_W-1:0] addr,
    input  [ WIDTH-1:0] wdata,
    output [ WIDTH-1:0] rdata
);

  // ===========================================================================
  // Macro choice
  // ===========================================================================
  // Arrays up to FLOP_MAX_BITS stay in flops. Larger ones take the macro
  // of the least cost, counting every tile as its bits plus TILE_COST_BITS for
  // its periphery, and of equal ones the fewest tiles.
  localparam FLOP_MAX_BITS = 4096;
  localparam TILE_COST_BITS = 2048;
  localparam MACRO_KINDS = 8;

  localparam KIND_256X256 = 0;
  localparam KIND_64X256 = 1;
  localparam KIND_2048X39 = 2;
  localparam KIND_256X128 = 3;
  localparam KIND_256X64 = 4;
  localparam KIND_128X64 = 5;
  localparam KIND_256X32 = 6;
  localparam KIND_256X34 = 7;

  function integer kind_words;
    input integer kind;
    begin
      case (kind)
        KIND_256X256: kind_words = 256;
        KIND_64X256:  kind_words = 64;
        KIND_2048X39: kind_words = 2048;
        KIND_256X128: kind_words = 256;
        KIND_256X64:  kind_words = 256;
        KIND_128X64:  kind_words = 128;
        KIND_256X32:  kind_words = 256;
        KIND_256X34:  kind_words = 256;
        default:      kind_words = 0;
      endcase
    end
  endfunction

  function integer kind_bits;
    input integer kind;
    begin
      case (kind)
        KIND_256X256: kind_bits = 256;
        KIND_64X256:  kind_bits = 256;
        KIND_2048X39: kind_bits = 39;
        KIND_256X128: kind_bits = 128;
        KIND_256X64:  kind_bits = 64;
        KIND_128X64:  kind_bits = 64;
        KIND_256X32:  kind_bits = 32;
        KIND_256X34:  kind_bits = 34;
        default:      kind_bits = 0;
      endcase
    end
  endfunction

  function integer kind_tiles;
    input integer kind;
    begin
      kind_tiles = ((DEPTH + kind_words(kind) - 1) / kind_words(kind)) *
          ((WIDTH + kind_bits(kind) - 1) / kind_bits(kind));
    end
  endfunction

  function integer best_kind;
    input integer unused;
    integer kind;
    integer best_total;
    integer total;
    begin
      best_kind  = 0;
      best_total = kind_tiles(0) * (kind_words(0) * kind_bits(0) + TILE_COST_BITS);
      for (kind = 1; kind < MACRO_KINDS; kind = kind + 1) begin
        total = kind_tiles(kind) * (kind_words(kind) * kind_bits(kind) + TILE_COST_BITS);
        if ((total < best_total) || ((total == best_total) && (kind_tiles(
                kind
            ) < kind_tiles(
                best_kind
            )))) begin
          best_kind  = kind;
          best_total = total;
        end
      end
    end
  endfunction

  localparam USE_MACRO = (DEPTH * WIDTH) > FLOP_MAX_BITS;
  localparam KIND = best_kind(0);
  localparam M_WORDS = kind_words(KIND);
  localparam M_BITS = kind_bits(KIND);
  localparam M_ADDR_W = $clog2(M_WORDS);
  localparam ROWS = (DEPTH + M_WORDS - 1) / M_WORDS;
  localparam COLS = (WIDTH + M_BITS - 1) / M_BITS;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam LINE_W = COLS * M_BITS;

`ifndef SYNTHESIS
  // ===========================================================================
  // Error injection
  // ===========================================================================
  // Requests are queued so that several flips in one time step all land.
  localparam FLIP_SLOTS = 64;

  integer flip_addr_list [0:FLIP_SLOTS-1];
  integer flip_bit_list  [0:FLIP_SLOTS-1];
  integer flip_count = 0;
  event   flip_event;

  task flip_bit;
    input integer word;
    input integer bit_index;
    begin
      flip_addr_list[flip_count&(FLIP_SLOTS-1)] = word;
      flip_bit_list[flip_count&(FLIP_SLOTS-1)]  = bit_index;
      flip_count                                = flip_count + 1;
      ->flip_event;
    end
  endtask
`endif

  generate
    if (!USE_MACRO) begin : g_flops
      // =========================================================================
      // Flop array
      // =========================================================================
      reg [WIDTH-1:0] mem       [0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (en) begin
          if (we) mem[addr] <= wdata;
          else rdata_reg <= mem[addr];
        end
      end

      assign rdata = rdata_reg;

`ifndef SYNTHESIS
      /* verilator lint_off PROCASSINIT */
      // injection bookkeeping, simulation only
      integer served = 0;
      /* verilator lint_on PROCASSINIT */
      always @(flip_event) begin
        while (served < flip_count) begin
          mem[flip_addr_list[served&(FLIP_SLOTS-1)]][flip_bit_list[served&(FLIP_SLOTS-1)]] =
              ~mem[flip_addr_list[served&(FLIP_SLOTS-1)]][flip_bit_list[served&(FLIP_SLOTS-1)]];
          served = served + 1;
        end
      end
`endif
    end else begin : g_macros
      // =========================================================================
      // Macro tiles
      // =========================================================================
      /* verilator lint_off UNUSEDSIGNAL */
      // zero-extended so narrow and wide addresses split alike
      wire [ADDR_W+M_ADDR_W-1:0] addr_ext;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [       M_ADDR_W-1:0] macro_addr;
      wire [          ROW_W-1:0] row;
      wire [         LINE_W-1:0] wdata_line;
      wire [    ROWS*LINE_W-1:0] tile_rdata;
      reg  [          ROW_W-1:0] read_row_reg;
      reg                        read_done_reg;
      reg  [          WIDTH-1:0] hold_reg;
      reg  [          WIDTH-1:0] read_line;

      assign addr_ext   = {{M_ADDR_W{1'b0}}, addr};
      assign macro_addr = addr_ext[M_ADDR_W-1:0];
      if (ROWS > 1) begin : g_row
        assign row = addr_ext[M_ADDR_W+:ROW_W];
      end else begin : g_one_row
        assign row = 1'b0;
      end

      assign wdata_line[WIDTH-1:0] = wdata;
      if (LINE_W > WIDTH) begin : g_pad
        assign wdata_line[LINE_W-1:WIDTH] = {(LINE_W - WIDTH) {1'b0}};
      end

      genvar r;
      genvar c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_tile_row
        localparam [ROW_W-1:0] ROW_INDEX = r;
        wire ce;

        assign ce = en && (row == ROW_INDEX);

        for (c = 0; c < COLS; c = c + 1) begin : g_tile
          wire [M_BITS-1:0] tile_wdata;
          wire [M_BITS-1:0] tile_out;

          assign tile_wdata = wdata_line[c*M_BITS+:M_BITS];
          assign tile_rdata[r*LINE_W+c*M_BITS+:M_BITS] = tile_out;

          if (KIND == KIND_256X256) begin : g_m
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_out)
            );
          end else if (KIND == KIND_64X256) begin : g_m
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_out)
            );
          end else if (KIND == KIND_2048X39) begin : g_m
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_out)
            );
          end else if (KIND == KIND_256X128) begin : g_m
            fakeram_256x128 u_macro (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_out)
            );
          end else if (KIND == KIND_256X64) begin : g_m
            fakeram_256x64 u_macro (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_out)
            );
          end else if (KIND == KIND_128X64) begin : g_m
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_out)
            );
          end else if (KIND == KIND_256X32) begin : g_m
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_out)
            );
          end else begin : g_m
            fakeram7_256x34 u_macro (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_out)
            );
          end

`ifndef SYNTHESIS
          /* verilator lint_off PROCASSINIT */
          // injection bookkeeping, simulation only
          integer served = 0;
          /* verilator lint_on PROCASSINIT */
          always @(flip_event) begin
            while (served < flip_count) begin
              if ((flip_addr_list[served&(FLIP_SLOTS-1)] >= r * M_WORDS) &&
                  (flip_addr_list[served&(FLIP_SLOTS-1)] < (r + 1) * M_WORDS) &&
                  (flip_bit_list[served&(FLIP_SLOTS-1)] >= c * M_BITS) &&
                  (flip_bit_list[served&(FLIP_SLOTS-1)] < (c + 1) * M_BITS)) begin
                g_m.u_macro.flip_bit(flip_addr_list[served&(FLIP_SLOTS-1)] - r * M_WORDS,
                                     flip_bit_list[served&(FLIP_SLOTS-1)] - c * M_BITS);
              end
              served = served + 1;
            end
          end
`endif
        end
      end

      // read select and hold
      // The macros drive their outputs on writes too, so the last read word
      // is held in flops to keep rdata unchanged until the next read.
      always @(posedge clk) begin
        read_done_reg <= en && !we;
        if (en && !we) read_row_reg <= row;
        if (read_done_reg) hold_reg <= read_line;
      end

      integer row_index;
      always @(*) begin
        read_line = tile_rdata[WIDTH-1:0];
        for (row_index = 1; row_index < ROWS; row_index = row_index + 1) begin
          if (read_row_reg == row_index[ROW_W-1:0]) read_line = tile_rdata[row_index*LINE_W+:WIDTH];
        end
      end
      assign rdata = read_done_reg ? read_line : hold_reg;
    end
  endgenerate

endmodule
