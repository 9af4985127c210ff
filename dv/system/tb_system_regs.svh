// =============================================================================
// tb_system_regs.svh : reset values and reserved bits of every register
// =============================================================================

  // master port with a frame of 16 slots of 32 bits, no direction enabled
  localparam logic [31:0] QUIET_PORT    = (32'h1 << `RDN_TDM_CFG_MASTER) | (32'd15 << 6) |
                                          (32'(`RDN_TDM_SLOT_W32) << 10);

  // ===========================================================================
  // Register map
  // ===========================================================================
  // A row gives the reset value, the defined bits, the bits whose status the
  // map leaves open, the value written into the defined and open bits, and
  // the value read back. Every other bit is reserved and is written as one.
  // Open bits are never written as one, because the two readings of the map
  // would predict different read-backs.
  typedef struct {
    string       name;
    logic [19:0] addr;
    int          port;
    logic [31:0] reset;
    logic [31:0] defined;
    logic [31:0] open;
    logic [31:0] value;
    logic [31:0] after;
    logic [31:0] reset_skip;
    logic [31:0] after_skip;
    bit          write_err;
  } reg_row_t;

  reg_row_t map[$];

  function automatic void add(input int window, input logic [11:0] offset, input string name,
                              input logic [31:0] reset, input logic [31:0] defined, input logic [31:0] open,
                              input logic [31:0] value, input logic [31:0] after);
    reg_row_t row;
    row.name       = name;
    row.addr       = {4'h0, 4'(window), offset};
    row.port       = -1;
    row.reset      = reset;
    row.defined    = defined;
    row.open       = open;
    row.value      = value;
    row.after      = after;
    row.reset_skip = '0;
    row.after_skip = '0;
    row.write_err  = 0;
    map.push_back(row);
  endfunction

  // bits of the last row that change on their own
  function automatic void moving(input logic [31:0] reset_skip, input logic [31:0] after_skip);
    reg_row_t row;
    row            = map.pop_back();
    row.reset_skip = reset_skip;
    row.after_skip = after_skip;
    map.push_back(row);
  endfunction

  function automatic void data_path(input int port);
    reg_row_t row;
    row      = map.pop_back();
    row.port = port;
    map.push_back(row);
  endfunction

  function automatic void refused();
    reg_row_t row;
    row           = map.pop_back();
    row.write_err = 1;
    map.push_back(row);
  endfunction

  function automatic void build_map();
    logic [11:0] ch;

    //  window offset     name              reset        defined      open         value        after

    // TDM CTRL and the walk status first, while they still hold reset values
    for (int p = 0; p < PORTS; p++) begin
      add(4 + p, 'h000,     "CTRL",           'h0000_0003, 'h0000_0007, 'h0000_0000, 'h0000_0007, 'h0000_0007);
    end

    // data memory control
    add(3,     'h028,     "INIT_CTRL",      'h0000_0002, 'h0000_0007, 'h0000_0000, 'h0000_0006, 'h0000_0004);
    add(3,     'h000,     "SCRUB_CTRL",     'h0000_0000, 'h0000_0001, 'h0000_0000, 'h0000_0000, 'h0000_0000);
    add(3,     'h004,     "SCRUB_INTERVAL", 'h0000_0400, 'h0000_FFFF, 'h0000_0000, 'h0000_FFFF, 'h0000_FFFF);
    add(3,     'h008,     "SCRUB_POS",      'h0000_0000, 'h0000_7FFF, 'h0000_0000, 'h0000_7FFF, 'h0000_7FFF);
    add(3,     'h00C,     "SCRUB_PASSES",   'h0000_0000, 'hFFFF_FFFF, 'h0000_0000, 'hFFFF_FFFF, 'h0000_0000);
    add(3,     'h010,     "ECC_STATUS",     'h0000_0000, 'h0000_001F, 'h0000_0000, 'h0000_001F, 'h0000_0000);
    add(3,     'h014,     "CORR_COUNT",     'h0000_0000, 'hFFFF_FFFF, 'h0000_0000, 'hFFFF_FFFF, 'h0000_0000);
    add(3,     'h018,     "UNCORR_COUNT",   'h0000_0000, 'hFFFF_FFFF, 'h0000_0000, 'hFFFF_FFFF, 'h0000_0000);
    add(3,     'h01C,     "FIXED_COUNT",    'h0000_0000, 'hFFFF_FFFF, 'h0000_0000, 'hFFFF_FFFF, 'h0000_0000);
    add(3,     'h020,     "LAST_ADDR",      'h0000_0000, 'hFFFF_FFFF, 'h0000_0000, 'hFFFF_FFFF, 'h0000_0000);
    add(3,     'h024,     "LAST_INFO",      'h0000_0000, 'h0000_0FFF, 'h0000_0000, 'h0000_0FFF, 'h0000_0000);

    // control, instance 1 as tied in the testbench
    add(0,     'h000,     "ID",             'h5244_0101, 'hFFFF_FF03, 'h0000_0000, 'hFFFF_FF03, 'h5244_0101);
    add(0,     'h004,     "CORE_CTRL",      'h0000_0000, 'h0000_0003, 'h0000_0000, 'h0000_0000, 'h0000_0000);
    add(0,     'h008,     "BOOT_ADDR",      'h0000_0000, 'hFFFF_FFFC, 'h0000_0000, 'hFFFF_FFFC, 'hFFFF_FFFC);
    add(0,     'h010,     "IRQ_PENDING",    'h0000_0000, 'hFFFF_FFFF, 'h0000_0000, 'hFFFF_FFFF, 'h0000_0000);
    add(0,     'h014,     "IRQ_ENABLE",     'h0000_0000, 'h03FF_FFFF, 'hFC00_0000, 'h03FF_FFFF, 'h03FF_FFFF);
    add(0,     'h018,     "IRQ_CORE_MASK",  'h0000_0000, 'h03FF_FFFF, 'hFC00_0000, 'h03FF_FFFF, 'h03FF_FFFF);
    add(0,     'h01C,     "IRQ_HOST_MASK",  'h0000_0000, 'h03FF_FFFF, 'hFC00_0000, 'h03FF_FFFF, 'h03FF_FFFF);
    add(0,     'h020,     "IRQ_PRIO_LO",    'h0000_0000, 'hFFFF_FFFF, 'h0000_0000, 'hFFFF_FFFF, 'hFFFF_FFFF);
    add(0,     'h024,     "IRQ_PRIO_HI",    'h0000_0000, 'h000F_FFFF, 'hFFF0_0000, 'h000F_FFFF, 'h000F_FFFF);
    add(0,     'h028,     "IRQ_CLAIM",      'h0000_0000, 'h8000_001F, 'h0000_0000, 'h8000_001F, 'h0000_0000);
    add(0,     'h02C,     "IRQ_STATUS",     'h0000_0000, 'h0000_0003, 'h0000_0000, 'h0000_0003, 'h0000_0000);
    add(0,     'h030,     "HOST_DOORBELL",  'h0000_0000, 'h0000_0001, 'h0000_0000, 'h0000_0000, 'h0000_0000);
    add(0,     'h034,     "CORE_DOORBELL",  'h0000_0000, 'h0000_0001, 'h0000_0000, 'h0000_0000, 'h0000_0000);
    add(0,     'h040,     "WDT_LOAD",       'h00FF_FFFF, 'h0000_0000, 'hFFFF_FFFF, 'h00FF_FFFF, 'h00FF_FFFF);
    add(0,     'h044,     "WDT_CTRL",       'h0000_0000, 'h0000_0001, 'h0000_0000, 'h0000_0000, 'h0000_0000);
    add(0,     'h048,     "WDT_KICK",       'h0000_0000, 'h0000_0000, 'h0000_0000, 'h0000_0000, 'h0000_0000);
    add(0,     'h04C,     "WDT_COUNT",      'h00FF_FFFF, 'hFFFF_FFFF, 'h0000_0000, 'hFFFF_FFFF, 'h00FF_FFFF);
    add(0,     'h050,     "WDT_STATUS",     'h0000_0000, 'h0000_0003, 'h0000_0000, 'h0000_0003, 'h0000_0000);

    // error unit
    add(1,     'h000,     "FAULT",          'h0000_0000, 'h0000_0003, 'h0000_0000, 'h0000_0003, 'h0000_0000);
    add(1,     'h004,     "VALID",          'h0000_0000, 'h0000_FFFF, 'h0000_0000, 'h0000_FFFF, 'h0000_0000);
    for (int s = 0; s < 16; s++) begin
      ch = 'h100 + 12'(8 * s);
      add(1,     ch,        "LOG_STATUS",     'h0000_0000, 'h00FF_FF07, 'h0000_0000, 'h00FF_FF07, 'h0000_0000);
      add(1,     ch + 4,    "LOG_ADDR",       'h0000_0000, 'hFFFF_FFFF, 'h0000_0000, 'hFFFF_FFFF, 'h0000_0000);
    end

    // cache control: the command runs INV_RANGE on an empty range, START
    // above END
    add(2,     'h000,     "CTRL",           'h0000_0001, 'h0000_0001, 'h0000_0000, 'h0000_0001, 'h0000_0001);
    add(2,     'h008,     "START",          'h0000_0000, 'hFFFF_FFC0, 'h0000_003F, 'hFFFF_FFC0, 'hFFFF_FFC0);
    add(2,     'h00C,     "END",            'h0000_0000, 'hFFFF_FFC0, 'h0000_003F, 'hFFFF_FF80, 'hFFFF_FF80);
    add(2,     'h010,     "STATUS",         'h0000_0000, 'h0000_0007, 'h0000_0000, 'h0000_0007, 'h0000_0000);
    refused();
    add(2,     'h004,     "CMD",            'h0000_0000, 'h0000_0013, 'h0000_0000, 'h0000_0001, 'h0000_0001);

    // TDM configuration, written while the port is held in reset
    for (int p = 0; p < PORTS; p++) begin
      add(4 + p, 'h004,     "CFG",            'h0000_0000, 'h000F_FFFF, 'h0000_0000, 'h000F_FBFF, 'h000F_FBFF);
      add(4 + p, 'h008,     "DIV",            'h0000_0000, 'h0000_00FF, 'h0000_0000, 'h0000_00FF, 'h0000_00FF);
      add(4 + p, 'h00C,     "TIMEOUT",        'h0001_0000, 'h00FF_FFFF, 'h0000_0000, 'h00FF_FFFF, 'h00FF_FFFF);
      add(4 + p, 'h010,     "RX_EN",          'h0000_0000, 'h0000_FFFF, 'h0000_0000, 'h0000_FFFF, 'h0000_FFFF);
      add(4 + p, 'h014,     "TX_EN",          'h0000_0000, 'h0000_FFFF, 'h0000_0000, 'h0000_FFFF, 'h0000_FFFF);
      add(4 + p, 'h018,     "RX_MAP0",        'h0000_0000, 'hFFFF_FFFF, 'h0000_0000, 'hFFFF_FFFF, 'hFFFF_FFFF);
      add(4 + p, 'h01C,     "RX_MAP1",        'h0000_0000, 'hFFFF_FFFF, 'h0000_0000, 'hFFFF_FFFF, 'hFFFF_FFFF);
      add(4 + p, 'h020,     "TX_MAP0",        'h0000_0000, 'hFFFF_FFFF, 'h0000_0000, 'hFFFF_FFFF, 'hFFFF_FFFF);
      add(4 + p, 'h024,     "TX_MAP1",        'h0000_0000, 'hFFFF_FFFF, 'h0000_0000, 'hFFFF_FFFF, 'hFFFF_FFFF);
      add(4 + p, 'h028,     "IRQ_EN",         'h0000_0000, 'h0000_FF00, 'h0000_0000, 'h0000_FF00, 'h0000_FF00);
    end

    // audio DMA: a disabled copy channel with every other field set
    for (int c = 0; c < 16; c++) begin
      ch = 'h100 + 12'('h20 * c);
      add(8,     ch + 'h00, "CH_CTRL",        'h0000_0000, 'h0000_1FFF, 'h0000_0000, 'h0000_1FF8, 'h0000_1FF8);
      add(8,     ch + 'h04, "CH_RING",        'h0000_0000, 'h0003_FFF0, 'h0000_0000, 'h0003_FFF0, 'h0003_FFF0);
      add(8,     ch + 'h08, "CH_DESC",        'h0000_0000, 'h0003_FFF0, 'h0000_0000, 'h0003_FFF0, 'h0000_0000);
      add(8,     ch + 'h0C, "CH_STATUS",      'h0000_0000, 'h0000_0F0F, 'h0000_0000, 'h0000_0F0F, 'h0000_0000);
      add(8,     ch + 'h10, "CH_SUBST",       'h0000_0000, 'h0000_FFFF, 'h0000_0000, 'h0000_FFFF, 'h0000_0000);
      add(8,     ch + 'h14, "CH_FRAMES",      'h0000_0000, 'h0000_FFFF, 'h0000_0000, 'h0000_FFFF, 'h0000_0000);
    end

    // converter, rate generators left off
    add(9,     'h000,     "ASRC_CTRL",      'h0000_0000, 'h0000_000F, 'h0000_0000, 'h0000_0000, 'h0000_0000);
    add(9,     'h004,     "LOCK_CFG",       'h0004_0A40, 'h001F_1FFF, 'h0000_0000, 'h001F_1FFF, 'h001F_1FFF);
    add(9,     'h008,     "GAIN_CFG",       'h1008_0602, 'h1F1F_1F1F, 'h0000_0000, 'h1F1F_1F1F, 'h1F1F_1F1F);
    add(9,     'h00C,     "RAMP_CFG",       'h0000_0100, 'h0001_FFFF, 'h0000_0000, 'h0000_8000, 'h0000_8000);
    for (int g = 0; g < 4; g++) begin
      ch = 'h010 + 12'(4 * g);
      add(9,     ch,        "GEN_PERIOD",     'h0000_0000, 'hFFFF_FFFF, 'h0000_0000, 'hFFFF_FFFF, 'hFFFF_FFFF);
    end
    add(9,     'h020,     "LANE_BUSY0",     'h0000_0000, 'hFFFF_FFFF, 'h0000_0000, 'hFFFF_FFFF, 'h0000_0000);
    add(9,     'h024,     "LANE_BUSY1",     'h0000_0000, 'hFFFF_FFFF, 'h0000_0000, 'hFFFF_FFFF, 'h0000_0000);
    add(9,     'h028,     "CYCLES",         'h0000_0000, 'hFFFF_FFFF, 'h0000_0000, 'hFFFF_FFFF, 'h0000_0000);
    moving('hFFFF_FFFF, 'hFFFF_FFFF);
    add(9,     'h02C,     "IRQ_SUMMARY",    'h0000_0000, 'h0000_FFFF, 'h0000_0000, 'h0000_FFFF, 'h0000_0000);
    add(9,     'h030,     "PAR_CNT",        'h0000_0000, 'h0000_FFFF, 'h0000_0000, 'h0000_FFFF, 'h0000_0000);

    // converter channels, disabled and out of reset
    for (int c = 0; c < 16; c++) begin
      ch = 'h100 + 12'('h20 * c);
      add(9,     ch + 'h00, "CH_CTRL",        'h0000_0000, 'h0000_0773, 'h0000_0000, 'h0000_0770, 'h0000_0770);
      add(9,     ch + 'h04, "CH_STATUS",      'h0000_0004, 'h0000_FF77, 'h0000_0000, 'h0000_FF77, 'h0000_0004);
      add(9,     ch + 'h08, "CH_IRQ_EN",      'h0000_0000, 'h0000_FF00, 'h0000_0000, 'h0000_FF00, 'h0000_FF00);
      add(9,     ch + 'h0C, "CH_RATIO",       'h0000_0000, 'hFFFF_FFFF, 'h0000_0000, 'hFFFF_FFFF, 'h0000_0000);
      add(9,     ch + 'h10, "CH_PHASE",       'h0000_0000, 'hFFFF_FFFF, 'h0000_0000, 'hFFFF_FFFF, 'h0000_0000);
      add(9,     ch + 'h14, "CH_GAIN",        'h0000_0000, 'h0001_FFFF, 'h0000_0000, 'h0001_FFFF, 'h0000_0000);
      add(9,     ch + 'h18, "CH_COUNT",       'h0000_0000, 'hFFFF_FFFF, 'h0000_0000, 'hFFFF_FFFF, 'h0000_0000);
      add(9,     ch + 'h1C, "CH_SAMPLES",     'h0000_0000, 'hFFFF_FFFF, 'h0000_0000, 'hFFFF_FFFF, 'h0000_0000);
    end

    // TDM data path, reached once the port runs; LOCKED and PERIOD follow
    // the frames
    for (int p = 0; p < PORTS; p++) begin
      add(4 + p, 'h040,     "STATUS",         'h0000_0000, 'h0000_FF01, 'h0000_0000, 'h0000_FF01, 'h0000_0000);
      moving('h0000_0001, 'h0000_0001);
      data_path(p);
      add(4 + p, 'h044,     "SYNC_CNT",       'h0000_0000, 'h0000_FFFF, 'h0000_0000, 'h0000_FFFF, 'h0000_0000);
      data_path(p);
      add(4 + p, 'h048,     "OVF_CNT",        'h0000_0000, 'h0000_FFFF, 'h0000_0000, 'h0000_FFFF, 'h0000_0000);
      data_path(p);
      add(4 + p, 'h04C,     "UNF_CNT",        'h0000_0000, 'h0000_FFFF, 'h0000_0000, 'h0000_FFFF, 'h0000_0000);
      data_path(p);
      add(4 + p, 'h050,     "PAR_CNT",        'h0000_0000, 'h0000_FFFF, 'h0000_0000, 'h0000_FFFF, 'h0000_0000);
      data_path(p);
      add(4 + p, 'h054,     "PERIOD",         'h0000_0000, 'h00FF_FFFF, 'h0000_0000, 'h00FF_FFFF, 'h0000_0000);
      moving('h0000_0000, 'h00FF_FFFF);
      data_path(p);
      add(4 + p, 'h058,     "RX_FRAMES",      'h0000_0000, 'hFFFF_FFFF, 'h0000_0000, 'hFFFF_FFFF, 'h0000_0000);
      data_path(p);
    end
  endfunction

  // window, and channel or log, of an address
  function automatic string where(input logic [19:0] addr);
    int window;
    int offset;
    window = int'(addr[15:12]);
    offset = int'(addr[11:0]);
    case (window)
      0:       return "CTRL";
      1:       return offset >= 'h100 ? $sformatf("ERR log %0d", (offset - 'h100) / 8) : "ERR";
      2:       return "CACHE";
      3:       return "DMEM";
      8:       return $sformatf("DMA ch %0d", (offset - 'h100) / 'h20);
      9:       return offset >= 'h100 ? $sformatf("ASRC ch %0d", (offset - 'h100) / 'h20) : "ASRC";
      default: return $sformatf("TDM%0d", window - 4);
    endcase
  endfunction

  // ===========================================================================
  // Checks
  // ===========================================================================
  int unsigned reset_checks;
  int unsigned write_checks;
  int unsigned cases;

  function automatic void report(input reg_row_t row, input string written, input logic [31:0] expected,
                                 input string seen);
    cases++;
    $display("tb_system_regs: case %-10s %-14s %s  written %-8s  expected %s  seen %s", where(row.addr), row.name,
             $sformatf("0x%05h", row.addr), written, $sformatf("%08h", expected), seen);
  endfunction

  task automatic check_reset(input reg_row_t row);
    logic [31:0] value;
    bit          err;
    logic [31:0] compared;
    apb_access(1'b0, row.addr, 32'h0, value, err);
    reset_checks++;
    compared = ~row.reset_skip;
    if (err) report(row, "reset", row.reset, "PSLVERR");
    else if ((value & compared) !== (row.reset & compared)) report(row, "reset", row.reset, $sformatf("%08h", value));
  endtask

  task automatic check_write(input reg_row_t row);
    logic [31:0] written;
    logic [31:0] value;
    logic [31:0] unused;
    logic [31:0] compared;
    bit          err;
    written = (row.value & (row.defined | row.open)) | ~(row.defined | row.open);
    apb_access(1'b1, row.addr, written, unused, err);
    if (err !== row.write_err) begin
      report(row, $sformatf("%08h", written), row.after, err ? "PSLVERR on the write" : "no PSLVERR on the write");
    end
    apb_access(1'b0, row.addr, 32'h0, value, err);
    write_checks++;
    compared = ~row.after_skip;
    if (err) report(row, $sformatf("%08h", written), row.after, "PSLVERR");
    else if ((value & compared) !== (row.after & compared)) begin
      report(row, $sformatf("%08h", written), row.after, $sformatf("%08h", value));
    end
  endtask

  task automatic wait_walk();
    logic [31:0] value;
    int          tries;
    tries = 0;
    do begin
      wait_cycles(64);
      apb_read(dmem_csr(`RDN_DMEM_REG_INIT_CTRL), value);
      tries++;
    end while (!value[`RDN_DMEM_INIT_CTRL_DONE] && tries < 200);
    check(value[`RDN_DMEM_INIT_CTRL_DONE], "initialization walk never finished");
  endtask

  task automatic quiet_port(input int port);
    apb_write(tdm_reg(port, `RDN_TDM_CFG), QUIET_PORT);
    apb_write(tdm_reg(port, `RDN_TDM_DIV), 32'h0);
    apb_write(tdm_reg(port, `RDN_TDM_RX_EN), 32'h0);
    apb_write(tdm_reg(port, `RDN_TDM_TX_EN), 32'h0);
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================
  initial if (on) begin
    fork
      begin
        wait (cycle > 100_000);
        fail("watchdog: test still running after 100,000 cycles");
        $finish;
      end
    join_none

    build_map();
    foreach (map[i]) begin
      if (map[i].open != 0) begin
        $display("tb_system_regs: %s %s bits %08h not settled by the map, written as in the reset value",
                 where(map[i].addr), map[i].name, map[i].open);
      end
    end

    // reset without the walk of reset_and_init, so that INIT_CTRL reads BUSY
    rst_n         = 1'b0;
    mclk_rst_n    = 1'b0;
    codec_enable  = 1'b0;
    s_apb_psel    = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_pwrite  = 1'b0;
    s_apb_paddr   = '0;
    s_apb_pwdata  = '0;
    s_apb_pstrb   = '0;
    s_apb_pprot   = '0;
    cycle         = 0;
    repeat (20) @(posedge clk);
    fork
      begin
        repeat (3) @(posedge mclk);
        mclk_rst_n <= 1'b1;
      end
    join_none
    rst_n <= 1'b1;
    @(posedge clk);

    // reset values
    foreach (map[i]) if (map[i].port < 0) check_reset(map[i]);

    // reserved bits
    wait_walk();
    for (int p = 0; p < PORTS; p++) wait_serial_reset(p);
    foreach (map[i]) if (map[i].port < 0) check_write(map[i]);

    // data-path registers of each port once it runs
    for (int p = 0; p < PORTS; p++) begin
      quiet_port(p);
      leave_port_reset(p);
      // The first FSYNC of a master port comes as its serial side leaves
      // reset and the second a frame (7,500 cycles) later. PERIOD is read
      // between the two, where it must still hold its reset value.
      wait_cycles(1000);
      foreach (map[i]) if (map[i].port == p) check_reset(map[i]);
      foreach (map[i]) if (map[i].port == p) check_write(map[i]);
    end

    $display("tb_system_regs: %0d registers, %0d reset and %0d write checks, %0d cases, %0d cycles", map.size(),
             reset_checks, write_checks, cases, cycle);
    check(cases == 0, $sformatf("%0d registers differ from the map", cases));
    if (!test_failed) $display("TEST PASSED");
    $finish;
  end
