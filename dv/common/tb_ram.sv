// =============================================================================
// tb_ram.sv : RAM wrappers against reference arrays
// =============================================================================

module tb_ram;

  localparam CYCLES = 20000;
  localparam WATCHDOG_CYCLES = CYCLES + 1000;

  reg     clk = 1'b0;
  integer seed = 1;
  integer errors = 0;
  integer cycles = 0;
  integer reads_checked = 0;
  integer flips_done = 0;
  reg     running = 1'b0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $error("watchdog expired");
      $finish;
    end
  end

  // ===========================================================================
  // One-port wrapper with its reference
  // ===========================================================================
  // Stimulus changes on the falling edge. A read is checked in every cycle
  // after it until the next read, because rdata must hold across writes and
  // idle cycles. Bit flips go to the wrapper and to the reference alike.
  `define SP_UNDER_TEST(NAME, DEPTH_V, WIDTH_V, ADDR_W_V)                                       \
  reg                  NAME``_en = 1'b0;                                                      \
  reg                  NAME``_we = 1'b0;                                                      \
  reg  [ADDR_W_V-1:0]  NAME``_addr = {ADDR_W_V{1'b0}};                                        \
  reg  [WIDTH_V-1:0]   NAME``_wdata = {WIDTH_V{1'b0}};                                        \
  wire [WIDTH_V-1:0]   NAME``_rdata;                                                          \
  reg  [WIDTH_V-1:0]   NAME``_ref [0:DEPTH_V-1];                                              \
  reg                  NAME``_known [0:DEPTH_V-1];                                            \
  reg  [WIDTH_V-1:0]   NAME``_expected;                                                       \
  reg                  NAME``_expect_valid = 1'b0;                                            \
  integer              NAME``_index;                                                          \
  integer              NAME``_flip_addr;                                                      \
  integer              NAME``_flip_bit;                                                       \
                                                                                              \
  rdn_ram_sp #(                                                                               \
      .DEPTH (DEPTH_V),                                                                       \
      .WIDTH (WIDTH_V),                                                                       \
      .ADDR_W(ADDR_W_V)                                                                       \
  ) NAME (                                                                                    \
      .clk  (clk),                                                                            \
      .en   (NAME``_en),                                                                      \
      .we   (NAME``_we),                                                                      \
      .addr (NAME``_addr),                                                                    \
      .wdata(NAME``_wdata),                                                                   \
      .rdata(NAME``_rdata)                                                                    \
  );                                                                                          \
                                                                                              \
  initial begin                                                                               \
    for (NAME``_index = 0; NAME``_index < DEPTH_V; NAME``_index = NAME``_index + 1)           \
      NAME``_known[NAME``_index] = 1'b0;                                                      \
  end                                                                                         \
                                                                                              \
  always @(posedge clk) begin                                                                 \
    if (running && NAME``_en) begin                                                          \
      if (NAME``_we) begin                                                                    \
        NAME``_ref[NAME``_addr] = NAME``_wdata;                                               \
        NAME``_known[NAME``_addr] = 1'b1;                                                     \
      end else begin                                                                          \
        NAME``_expected = NAME``_ref[NAME``_addr];                                            \
        NAME``_expect_valid = NAME``_known[NAME``_addr];                                      \
      end                                                                                     \
    end                                                                                       \
  end                                                                                         \
                                                                                              \
  always @(negedge clk) begin                                                                 \
    if (running) begin                                                                        \
      if (NAME``_expect_valid) begin                                                          \
        reads_checked = reads_checked + 1;                                                    \
        if (NAME``_rdata !== NAME``_expected) begin                                           \
          $error("%m: read data %h, expected %h", NAME``_rdata, NAME``_expected);              \
          errors = errors + 1;                                                                \
        end                                                                                   \
      end                                                                                     \
      NAME``_en = ($urandom % 4) != 0;                                                        \
      NAME``_we = ($urandom % 2) != 0;                                                        \
      NAME``_addr = $urandom % DEPTH_V;                                                       \
      for (NAME``_index = 0; NAME``_index < WIDTH_V; NAME``_index = NAME``_index + 32)        \
        NAME``_wdata = {NAME``_wdata, $urandom};                                              \
      if (($urandom % 16) == 0) begin                                                         \
        NAME``_flip_addr = $urandom % DEPTH_V;                                                \
        NAME``_flip_bit  = $urandom % WIDTH_V;                                                \
        if (NAME``_known[NAME``_flip_addr]) begin                                             \
          NAME.flip_bit(NAME``_flip_addr, NAME``_flip_bit);                                   \
          NAME``_ref[NAME``_flip_addr][NAME``_flip_bit] =                                     \
              !NAME``_ref[NAME``_flip_addr][NAME``_flip_bit];                                 \
          flips_done = flips_done + 1;                                                        \
        end                                                                                   \
      end                                                                                     \
    end                                                                                       \
  end

  // ===========================================================================
  // One-read one-write wrapper with its reference
  // ===========================================================================
  `define RF_UNDER_TEST(NAME, DEPTH_V, WIDTH_V, ADDR_W_V)                                       \
  reg                  NAME``_rd_en = 1'b0;                                                   \
  reg  [ADDR_W_V-1:0]  NAME``_rd_addr = {ADDR_W_V{1'b0}};                                     \
  wire [WIDTH_V-1:0]   NAME``_rd_data;                                                        \
  reg                  NAME``_wr_en = 1'b0;                                                   \
  reg  [ADDR_W_V-1:0]  NAME``_wr_addr = {ADDR_W_V{1'b0}};                                     \
  reg  [WIDTH_V-1:0]   NAME``_wr_data = {WIDTH_V{1'b0}};                                      \
  reg  [WIDTH_V-1:0]   NAME``_ref [0:DEPTH_V-1];                                              \
  reg                  NAME``_known [0:DEPTH_V-1];                                            \
  reg  [WIDTH_V-1:0]   NAME``_expected;                                                       \
  reg                  NAME``_expect_valid = 1'b0;                                            \
  integer              NAME``_index;                                                          \
  integer              NAME``_flip_addr;                                                      \
  integer              NAME``_flip_bit;                                                       \
                                                                                              \
  rdn_ram_1r1w #(                                                                             \
      .DEPTH (DEPTH_V),                                                                       \
      .WIDTH (WIDTH_V),                                                                       \
      .ADDR_W(ADDR_W_V)                                                                       \
  ) NAME (                                                                                    \
      .clk    (clk),                                                                          \
      .rd_en  (NAME``_rd_en),                                                                 \
      .rd_addr(NAME``_rd_addr),                                                               \
      .rd_data(NAME``_rd_data),                                                               \
      .wr_en  (NAME``_wr_en),                                                                 \
      .wr_addr(NAME``_wr_addr),                                                               \
      .wr_data(NAME``_wr_data)                                                                \
  );                                                                                          \
                                                                                              \
  initial begin                                                                               \
    for (NAME``_index = 0; NAME``_index < DEPTH_V; NAME``_index = NAME``_index + 1)           \
      NAME``_known[NAME``_index] = 1'b0;                                                      \
  end                                                                                         \
                                                                                              \
  always @(posedge clk) begin                                                                 \
    if (running) begin                                                                        \
      if (NAME``_rd_en) begin                                                                 \
        NAME``_expected = NAME``_ref[NAME``_rd_addr];                                         \
        NAME``_expect_valid = NAME``_known[NAME``_rd_addr];                                   \
      end                                                                                     \
      if (NAME``_wr_en) begin                                                                 \
        NAME``_ref[NAME``_wr_addr] = NAME``_wr_data;                                          \
        NAME``_known[NAME``_wr_addr] = 1'b1;                                                  \
      end                                                                                     \
    end                                                                                       \
  end                                                                                         \
                                                                                              \
  always @(negedge clk) begin                                                                 \
    if (running) begin                                                                        \
      if (NAME``_expect_valid) begin                                                          \
        reads_checked = reads_checked + 1;                                                    \
        if (NAME``_rd_data !== NAME``_expected) begin                                         \
          $error("%m: read data %h, expected %h", NAME``_rd_data, NAME``_expected);            \
          errors = errors + 1;                                                                \
        end                                                                                   \
      end                                                                                     \
      NAME``_rd_en = ($urandom % 3) != 0;                                                     \
      NAME``_wr_en = ($urandom % 2) != 0;                                                     \
      NAME``_rd_addr = $urandom % DEPTH_V;                                                    \
      NAME``_wr_addr = (($urandom % 4) == 0) ? NAME``_rd_addr : ($urandom % DEPTH_V);         \
      for (NAME``_index = 0; NAME``_index < WIDTH_V; NAME``_index = NAME``_index + 32)        \
        NAME``_wr_data = {NAME``_wr_data, $urandom};                                          \
      if (($urandom % 16) == 0) begin                                                         \
        NAME``_flip_addr = $urandom % DEPTH_V;                                                \
        NAME``_flip_bit  = $urandom % WIDTH_V;                                                \
        if (NAME``_known[NAME``_flip_addr]) begin                                             \
          NAME.flip_bit(NAME``_flip_addr, NAME``_flip_bit);                                   \
          NAME``_ref[NAME``_flip_addr][NAME``_flip_bit] =                                     \
              !NAME``_ref[NAME``_flip_addr][NAME``_flip_bit];                                 \
          flips_done = flips_done + 1;                                                        \
        end                                                                                   \
      end                                                                                     \
    end                                                                                       \
  end

  // ===========================================================================
  // Instances
  // ===========================================================================
  // flops
  `SP_UNDER_TEST(u_sp_flops, 64, 32, 6)
  // one 256x32 macro
  `SP_UNDER_TEST(u_sp_one, 256, 32, 8)
  // 2048x39 macros, two deep and two wide
  `SP_UNDER_TEST(dut, 4096, 72, 12)
  // 128x64 macros, three deep with a partial last row
  `SP_UNDER_TEST(u_sp_rows, 300, 64, 9)
  // one 256x256 macro
  `SP_UNDER_TEST(u_sp_wide, 256, 256, 8)
  // flops
  `RF_UNDER_TEST(u_rf_flops, 32, 16, 5)
  // 128x64 register files, two deep and two wide
  `RF_UNDER_TEST(u_rf_macro, 256, 100, 8)

  // ===========================================================================
  // Run
  // ===========================================================================
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    repeat (2) @(posedge clk);
    @(negedge clk);
    running = 1'b1;
    repeat (CYCLES) @(posedge clk);
    @(negedge clk);
    running = 1'b0;
    $display("reads checked %0d, bits flipped %0d", reads_checked, flips_done);
    if (flips_done < 100) begin
      $error("too few flips");
      errors = errors + 1;
    end
    if (errors == 0) $display("TEST PASSED");
    else $error("%0d errors", errors);
    $finish;
  end

endmodule
