// =============================================================================
// tb_secded.sv : SECDED encoder and decoder over all error patterns
// =============================================================================

`include "rdn_defs.vh"

module tb_secded;

  localparam DATA_W = 64;
  localparam CODE_W = 72;
  localparam WATCHDOG_CYCLES = 400000;

  reg            clk = 1'b0;
  reg     [63:0] data_in;
  wire    [ 7:0] check_out;
  reg     [63:0] data_rx;
  reg     [ 7:0] check_rx;
  wire    [63:0] data_corrected;
  wire    [ 7:0] syndrome;
  wire           err_single;
  wire           err_double;
  wire           err_poison;

  integer        seed = 1;
  integer        errors = 0;
  integer        cycles = 0;

  // ===========================================================================
  // Design under test
  // ===========================================================================
  rdn_secded_enc u_enc (
      .data (data_in),
      .check(check_out)
  );

  rdn_secded_dec dut (
      .data          (data_rx),
      .check         (check_rx),
      .data_corrected(data_corrected),
      .syndrome      (syndrome),
      .err_single    (err_single),
      .err_double    (err_double),
      .err_poison    (err_poison)
  );

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycles = cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $error("watchdog expired");
      $finish;
    end
  end

  // ===========================================================================
  // Reference code
  // ===========================================================================
  // Column j of the check matrix: the j-th weight-3 byte counting upward for
  // j below 56, otherwise 8'h1F rotated left by j - 56.
  reg [7:0] column_table[0:DATA_W-1];

  task build_columns;
    integer value;
    integer count;
    integer rotation;
    begin
      count = 0;
      for (value = 0; value < 256; value = value + 1) begin
        if ($countones(value[7:0]) == 3) begin
          column_table[count] = value[7:0];
          count = count + 1;
        end
      end
      for (rotation = 0; rotation < 8; rotation = rotation + 1) begin
        column_table[56+rotation] = {8'h1F, 8'h1F} >> (8 - rotation);
      end
    end
  endtask

  function [7:0] model_check;
    input [63:0] data;
    integer index;
    begin
      model_check = 8'h00;
      for (index = 0; index < DATA_W; index = index + 1) begin
        if (data[index]) model_check = model_check ^ column_table[index];
      end
    end
  endfunction

  // ===========================================================================
  // Checks
  // ===========================================================================
  task apply_code;
    input [71:0] code;
    begin
      data_rx  = code[63:0];
      check_rx = code[71:64];
      #1;
    end
  endtask

  task expect_clean;
    input [63:0] data;
    begin
      if (err_single || err_double || err_poison || (syndrome != 8'h00) ||
          (data_corrected != data)) begin
        $error("clean word %h flagged: s=%b d=%b p=%b syn=%h", data, err_single, err_double,
               err_poison, syndrome);
        errors = errors + 1;
      end
    end
  endtask

  task check_single;
    input [63:0] data;
    input [7:0] check;
    input integer position;
    reg [71:0] code;
    begin
      code = {check, data};
      code[position] = !code[position];
      apply_code(code);
      if (!err_single || err_double || err_poison || (data_corrected != data)) begin
        $error("single error at %0d of %h: s=%b d=%b p=%b corrected=%h", position, data,
               err_single, err_double, err_poison, data_corrected);
        errors = errors + 1;
      end
      if (syndrome != (position < DATA_W ? column_table[position] : (8'h01 << (position - 64)))) begin
        $error("single error at %0d: syndrome %h", position, syndrome);
        errors = errors + 1;
      end
    end
  endtask

  task check_double;
    input [63:0] data;
    input [7:0] check;
    input integer first;
    input integer second;
    reg [71:0] code;
    reg [ 7:0] expected_syndrome;
    begin
      code = {check, data};
      code[first] = !code[first];
      code[second] = !code[second];
      expected_syndrome = model_check(code[63:0]) ^ code[71:64];
      apply_code(code);
      if (err_single || !err_double || (data_corrected != code[63:0]) ||
          (syndrome != expected_syndrome) ||
          (err_poison != (expected_syndrome == `RDN_POISON_MASK))) begin
        $error("double error at %0d,%0d of %h: s=%b d=%b p=%b syn=%h", first, second, data,
               err_single, err_double, err_poison, syndrome);
        errors = errors + 1;
      end
    end
  endtask

  integer word;
  integer first;
  integer second;
  integer poison_hits;
  reg [63:0] data;
  reg [7:0] check;
  reg [71:0] code_flip;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    build_columns;
    poison_hits = 0;
    data_in = 64'h0;
    data_rx = 64'h0;
    check_rx = 8'h0;
    @(posedge clk);

    for (word = 0; word < 12; word = word + 1) begin
      case (word)
        0: data = 64'h0;
        1: data = {64{1'b1}};
        2: data = 64'h5555_5555_5555_5555;
        3: data = 64'h8000_0000_0000_0001;
        default: data = {$random(seed), $random(seed)};
      endcase

      // encoder
      data_in = data;
      #1;
      check = check_out;
      if (check != model_check(data)) begin
        $error("check bits of %h: %h, expected %h", data, check, model_check(data));
        errors = errors + 1;
      end

      // clean and poisoned words
      apply_code({check, data});
      expect_clean(data);
      apply_code({check ^ `RDN_POISON_MASK, data});
      if (!err_poison || !err_double || err_single || (data_corrected != data)) begin
        $error("poisoned word %h not flagged: d=%b p=%b", data, err_double, err_poison);
        errors = errors + 1;
      end

      // a poisoned word with one more flip stays uncorrectable
      for (first = 0; first < CODE_W; first = first + 1) begin
        code_flip = {check ^ `RDN_POISON_MASK, data};
        code_flip[first] = !code_flip[first];
        apply_code(code_flip);
        if (err_single || !err_double) begin
          $error("poisoned word %h with bit %0d flipped decodes as correctable", data, first);
          errors = errors + 1;
        end
      end

      // every single and double error pattern
      for (first = 0; first < CODE_W; first = first + 1) begin
        check_single(data, check, first);
        for (second = first + 1; second < CODE_W; second = second + 1) begin
          check_double(data, check, first, second);
          if (syndrome == `RDN_POISON_MASK) poison_hits = poison_hits + 1;
        end
      end
      @(posedge clk);
    end

    // random words through the encoder
    for (word = 0; word < 2000; word = word + 1) begin
      data = {$random(seed), $random(seed)};
      data_in = data;
      #1;
      if (check_out != model_check(data)) begin
        $error("check bits of %h: %h", data, check_out);
        errors = errors + 1;
      end
      apply_code({check_out, data});
      expect_clean(data);
    end

    if (poison_hits != 0) begin
      $error("%0d double-error patterns alias the poison mask", poison_hits);
      errors = errors + 1;
    end
    if (errors == 0) $display("TEST PASSED");
    else $error("%0d errors", errors);
    $finish;
  end

endmodule
