// =============================================================================
// tb_divsqrt.sv : divide and square-root unit against the ISA model
// =============================================================================

`include "rdn_defs.vh"

module tb_divsqrt;

  localparam HALF_PERIOD = 5;
  localparam LATENCY_LIMIT = 20;
  localparam WATCHDOG_CYCLES = 1000000;
  localparam RANDOM_OPS = 1500;
  localparam KILL_ROUNDS = 300;
  localparam RESET_ROUNDS = 40;
  localparam EDGE_N = 24;

  localparam [31:0] ALL_ONES = 32'hFFFF_FFFF;
  localparam [31:0] MOST_NEGATIVE = 32'h8000_0000;

  reg            clk = 1'b0;
  reg            rst_n = 1'b0;
  reg            start = 1'b0;
  reg     [ 2:0] func = 3'd0;
  reg     [ 4:0] dest = 5'd0;
  reg     [31:0] a = 32'd0;
  reg     [31:0] b = 32'd0;
  reg            kill = 1'b0;
  wire           busy;
  wire           done;
  wire    [ 4:0] done_dest;
  wire    [31:0] result;

  integer        seed = 1;
  integer        errors = 0;
  integer        cycle = 0;
  integer        checked = 0;
  integer        killed = 0;
  integer        worst_latency = 0;

  // ===========================================================================
  // Design under test
  // ===========================================================================
  rdn_divsqrt dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (start),
      .func     (func),
      .dest     (dest),
      .a        (a),
      .b        (b),
      .kill     (kill),
      .busy     (busy),
      .done     (done),
      .done_dest(done_dest),
      .result   (result)
  );

  always #HALF_PERIOD clk = !clk;

  // ===========================================================================
  // ISA model
  // ===========================================================================
  function [31:0] model_result;
    input [2:0] operation;
    input [31:0] dividend;
    input [31:0] divisor;
    reg signed [63:0] signed_dividend;
    reg signed [63:0] signed_divisor;
    reg signed [63:0] signed_answer;
    reg        [63:0] radicand;
    reg        [63:0] root;
    reg        [63:0] trial;
    integer           bit_index;
    begin
      signed_dividend = {{32{dividend[31]}}, dividend};
      signed_divisor  = {{32{divisor[31]}}, divisor};
      case (operation)
        `RDN_DIV_DIV: begin
          if (divisor == 32'd0) model_result = ALL_ONES;
          else if ((dividend == MOST_NEGATIVE) && (divisor == ALL_ONES))
            model_result = MOST_NEGATIVE;
          else begin
            signed_answer = signed_dividend / signed_divisor;
            model_result  = signed_answer[31:0];
          end
        end
        `RDN_DIV_DIVU: model_result = (divisor == 32'd0) ? ALL_ONES : dividend / divisor;
        `RDN_DIV_REM: begin
          if (divisor == 32'd0) model_result = dividend;
          else if ((dividend == MOST_NEGATIVE) && (divisor == ALL_ONES)) model_result = 32'd0;
          else begin
            signed_answer = signed_dividend % signed_divisor;
            model_result  = signed_answer[31:0];
          end
        end
        `RDN_DIV_REMU: model_result = (divisor == 32'd0) ? dividend : dividend % divisor;
        default: begin
          radicand = {dividend, 32'd0};
          root     = 64'd0;
          for (bit_index = 31; bit_index >= 0; bit_index = bit_index - 1) begin
            trial = root | (64'd1 << bit_index);
            if (trial * trial <= radicand) root = trial;
          end
          model_result = root[31:0];
        end
      endcase
    end
  endfunction

  // ===========================================================================
  // Monitor
  // ===========================================================================
  reg            pending = 1'b0;
  reg     [31:0] expected_result;
  reg     [ 4:0] expected_dest;
  reg     [ 2:0] pending_func;
  reg     [31:0] pending_a;
  reg     [31:0] pending_b;
  integer        start_cycle;
  integer        latency;
  reg            reset_seen = 1'b0;

  always @(posedge clk) begin
    cycle = cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog expired after %0d cycles", WATCHDOG_CYCLES);
      $finish;
    end

    if (!rst_n) begin
      pending    = 1'b0;
      reset_seen = 1'b1;
    end else begin
      if (reset_seen && (busy || done)) begin
        $error("busy=%b done=%b in the first cycle after reset", busy, done);
        errors = errors + 1;
      end
      reset_seen = 1'b0;

      // result
      if (done) begin
        if (!pending) begin
          $error("done without an operation in flight (result %h)", result);
          errors = errors + 1;
        end else begin
          latency = cycle - start_cycle + 1;
          if (latency > worst_latency) worst_latency = latency;
          if (latency > LATENCY_LIMIT) begin
            $error("func %0d a=%h b=%h took %0d cycles", pending_func, pending_a, pending_b,
                   latency);
            errors = errors + 1;
          end
          if ((result !== expected_result) || (done_dest !== expected_dest)) begin
            $error("func %0d a=%h b=%h: result %h dest %0d, expected %h dest %0d", pending_func,
                   pending_a, pending_b, result, done_dest, expected_result, expected_dest);
            errors = errors + 1;
          end
          checked = checked + 1;
          pending = 1'b0;
        end
      end else if (pending && (cycle - start_cycle + 1 >= LATENCY_LIMIT)) begin
        $error("func %0d a=%h b=%h: no result within %0d cycles", pending_func, pending_a,
               pending_b, LATENCY_LIMIT);
        errors  = errors + 1;
        pending = 1'b0;
      end

      // kill abandons the operation in flight and a start in the same cycle
      if (kill) begin
        if (pending) killed = killed + 1;
        pending = 1'b0;
      end

      // start
      if (start && !kill) begin
        pending         = 1'b1;
        pending_func    = func;
        pending_a       = a;
        pending_b       = b;
        expected_result = model_result(func, a, b);
        expected_dest   = dest;
        start_cycle     = cycle;
      end
    end
  end

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================
  // A local xorshift generator, because the simulators differ in $random.
  reg [31:0] random_state = 32'd1;

  function [31:0] draw;
    input integer unused;
    reg [31:0] next_state;
    begin
      next_state   = random_state ^ (random_state << 13);
      next_state   = next_state ^ (next_state >> 17);
      next_state   = next_state ^ (next_state << 5);
      random_state = next_state;
      draw         = next_state;
    end
  endfunction

  // Inputs change on the falling edge. Operands are scrambled after the start
  // cycle to show that the unit keeps its own copy.
  task scramble_inputs;
    begin
      func = draw(0);
      dest = draw(0);
      a    = draw(0);
      b    = draw(0);
    end
  endtask

  task wait_idle;
    begin
      while (busy) @(negedge clk);
    end
  endtask

  task issue;
    input [2:0] operation;
    input [31:0] dividend;
    input [31:0] divisor;
    begin
      wait_idle;
      func  = operation;
      dest  = draw(0);
      a     = dividend;
      b     = divisor;
      start = 1'b1;
      @(negedge clk);
      start = 1'b0;
      scramble_inputs;
    end
  endtask

  task drain;
    begin
      wait_idle;
      repeat (3) @(negedge clk);
    end
  endtask

  function [31:0] random_operand;
    input integer kind;
    reg [31:0] raw;
    begin
      raw = draw(0);
      case (kind)
        0: random_operand = raw & 32'h0000_00FF;
        1: random_operand = raw >> raw[4:0];
        2: random_operand = ~(raw >> raw[9:5]) + 1'b1;
        3: random_operand = (32'd1 << raw[4:0]) + {{30{raw[6]}}, raw[6:5]};
        4: random_operand = raw[7] ? ALL_ONES : MOST_NEGATIVE;
        default: random_operand = raw;
      endcase
    end
  endfunction

  function [2:0] random_function;
    input integer unused;
    begin
      random_function = (draw(0) & 32'h7FFF_FFFF) % 5;
    end
  endfunction

  // Operands are drawn one statement at a time, so every simulator makes the
  // same stimulus from a seed.
  task issue_random;
    input [2:0] operation;
    reg [31:0] dividend;
    reg [31:0] divisor;
    begin
      dividend = random_operand(draw(0) & 7);
      divisor  = random_operand(draw(0) & 7);
      issue(operation, dividend, divisor);
    end
  endtask

  // ===========================================================================
  // Edge operands
  // ===========================================================================
  reg [31:0] edge_values[0:EDGE_N-1];

  initial begin
    edge_values[0]  = 32'h0000_0000;
    edge_values[1]  = 32'h0000_0001;
    edge_values[2]  = 32'h0000_0002;
    edge_values[3]  = 32'h0000_0003;
    edge_values[4]  = 32'h0000_0007;
    edge_values[5]  = 32'h0000_FFFF;
    edge_values[6]  = 32'h0001_0000;
    edge_values[7]  = 32'h0001_0001;
    edge_values[8]  = 32'h1234_5678;
    edge_values[9]  = 32'h4000_0000;
    edge_values[10] = 32'h5555_5555;
    edge_values[11] = 32'h7FFF_FFFE;
    edge_values[12] = 32'h7FFF_FFFF;
    edge_values[13] = 32'h8000_0000;
    edge_values[14] = 32'h8000_0001;
    edge_values[15] = 32'hAAAA_AAAA;
    edge_values[16] = 32'hC000_0000;
    edge_values[17] = 32'hDEAD_BEEF;
    edge_values[18] = 32'hFFFE_FFFF;
    edge_values[19] = 32'hFFFF_0000;
    edge_values[20] = 32'hFFFF_FFF9;
    edge_values[21] = 32'hFFFF_FFFD;
    edge_values[22] = 32'hFFFF_FFFE;
    edge_values[23] = 32'hFFFF_FFFF;
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================
  integer operation;
  integer first;
  integer second;
  integer round;
  integer wait_cycles;
  reg [31:0] value;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("tb_divsqrt: seed %0d", seed);
    random_state = (seed == 0) ? 32'h2545_F491 : seed;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // every pair of edge operands, every function
    for (operation = `RDN_DIV_DIV; operation <= `RDN_DIV_SQRT; operation = operation + 1) begin
      for (first = 0; first < EDGE_N; first = first + 1) begin
        for (second = 0; second < EDGE_N; second = second + 1) begin
          issue(operation, edge_values[first], edge_values[second]);
        end
      end
    end

    // powers of two over powers of two, both signs
    for (first = 0; first < 32; first = first + 1) begin
      for (second = 0; second < 32; second = second + 1) begin
        issue(`RDN_DIV_DIV, 32'd1 << first, -(32'd1 << second));
        issue(`RDN_DIV_REMU, (32'd1 << first) - 1, 32'd1 << second);
      end
      issue(`RDN_DIV_SQRT, 32'd1 << first, 32'd0);
      issue(`RDN_DIV_SQRT, (32'd1 << first) - 1, 32'd0);
    end

    // negative divisors at and beside every power of two, where the count
    // of the complement needs its correction
    for (first = 0; first < 32; first = first + 1) begin
      for (second = -1; second <= 1; second = second + 1) begin
        issue(`RDN_DIV_DIV, 32'h7FFF_FFFF, -(32'd1 << first) + second);
        issue(`RDN_DIV_REM, 32'h8000_0001, -(32'd1 << first) + second);
        issue(`RDN_DIV_DIV, draw(0), -(32'd1 << first) + second);
      end
    end

    // perfect squares and their neighbours
    for (round = 0; round < 400; round = round + 1) begin
      value = (round < 200) ? round : (draw(0) & 32'h0000_FFFF);
      issue(`RDN_DIV_SQRT, value * value, 32'd0);
      issue(`RDN_DIV_SQRT, value * value - 1, 32'd0);
      issue(`RDN_DIV_SQRT, value * value + 1, 32'd0);
    end

    // unused function codes run as SQRT
    for (operation = 5; operation < 8; operation = operation + 1) begin
      issue_random(operation);
    end

    // random operands, with idle gaps now and then
    for (round = 0; round < RANDOM_OPS; round = round + 1) begin
      for (operation = `RDN_DIV_DIV; operation <= `RDN_DIV_SQRT; operation = operation + 1) begin
        issue_random(operation);
        if ((draw(0) & 15) == 0) repeat (draw(0) & 3) @(negedge clk);
      end
    end
    drain;

    // kill in flight, then a start in the next cycle
    for (round = 0; round < KILL_ROUNDS; round = round + 1) begin
      if (round % 4 == 0) begin
        // a start in a kill cycle is dropped
        wait_idle;
        kill  = 1'b1;
        start = 1'b1;
        func  = random_function(0);
        @(negedge clk);
        kill  = 1'b0;
        start = 1'b0;
      end
      issue_random(random_function(0));
      wait_cycles = round % (LATENCY_LIMIT - 1);
      repeat (wait_cycles) @(negedge clk);
      kill = 1'b1;
      @(negedge clk);
      kill = 1'b0;
      issue_random(random_function(0));
      if (round % 3 == 0) drain;
    end
    drain;

    // kill while idle changes nothing
    kill = 1'b1;
    @(negedge clk);
    kill = 1'b0;
    issue(`RDN_DIV_DIV, 32'hFFFF_FF9C, 32'd7);
    drain;

    // reset in flight, then a start in the first cycle after reset
    for (round = 0; round < RESET_ROUNDS; round = round + 1) begin
      issue_random(random_function(0));
      wait_cycles = round % LATENCY_LIMIT;
      repeat (wait_cycles) @(negedge clk);
      rst_n = 1'b0;
      repeat (1 + (round % 3)) @(negedge clk);
      rst_n = 1'b1;
      func  = random_function(0);
      dest  = draw(0);
      a     = draw(0);
      b     = random_operand(draw(0) & 7);
      start = 1'b1;
      @(negedge clk);
      start = 1'b0;
      scramble_inputs;
      drain;
    end

    drain;
    if (pending) begin
      $error("operation still in flight at the end");
      errors = errors + 1;
    end
    $display("tb_divsqrt: %0d results checked, %0d operations killed, worst latency %0d cycles",
             checked, killed, worst_latency);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
