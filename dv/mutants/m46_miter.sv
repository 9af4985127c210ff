// =============================================================================
// m46_miter.sv : converter lane against its fault m46, from reset
// =============================================================================

// m46_pair is built by the proof script. Its trigger is set when an output
// or a register of the two lanes differs, leaving out the value entries and
// the MAC, which are compared here. Both MACs take one free result.

`include "rdn_asrc_regs.vh"

module m46_miter (
    input wire clk,
    input wire rst_n,

    // job
    input wire        start,
    input wire [ 1:0] job_kind,
    input wire [ 3:0] job_channel,
    input wire [15:0] job_base,
    input wire [23:0] job_frac,
    input wire [23:0] job_sample,
    input wire [25:0] job_scale,
    input wire [15:0] job_gain,
    input wire [15:0] job_last_emit,

    // buffers
    input wire        rd_gnt,
    input wire [46:0] rd_data,
    input wire        wr_gnt,
    input wire        hrd_gnt,
    input wire [46:0] hrd_data,
    input wire        hwr_gnt,
    input wire        err_ready,

    // result of both MACs
    input wire [71:0] acc
);

  localparam [4:0] L_IDLE = 5'd0;
  localparam [4:0] L_LOAD = 5'd1;
  localparam [4:0] L_POWER = 5'd3;
  localparam [4:0] L_CHAIN = 5'd4;
  localparam [4:0] L_BRANCH = 5'd5;
  localparam [4:0] L_WRITE = 5'd9;
  localparam [4:0] L_SCALE = 5'd10;
  localparam [4:0] L_SCALE_WAIT = 5'd11;
  localparam [4:0] L_STORE = 5'd16;
  localparam [4:0] L_STREAM = 5'd17;
  localparam [4:0] L_SUM_WAIT = 5'd18;

  localparam [2:0] DEST_V = 3'd1;
  localparam [2:0] DEST_U = 3'd3;
  localparam [2:0] DEST_D = 3'd5;

  localparam [39:0] ONES = {40{1'b1}};

  // ===========================================================================
  // Lane pair
  // ===========================================================================
  wire         trigger;

  wire [639:0] value_gold;
  wire [639:0] value_gate;

  wire         op_valid_gold;
  wire         op_valid_gate;
  wire         op_load_gold;
  wire         op_load_gate;
  wire [ 39:0] op_a_gold;
  wire [ 39:0] op_a_gate;
  wire [ 27:0] op_b_gold;
  wire [ 27:0] op_b_gate;
  wire [ 39:0] op_preload_gold;
  wire [ 39:0] op_preload_gate;
  wire [  6:0] op_tag_gold;
  wire [  6:0] op_tag_gate;

  wire [  4:0] stage_valid_gold;
  wire [  4:0] stage_valid_gate;
  wire [ 34:0] stage_tag_gold;
  wire [ 34:0] stage_tag_gate;

  wire [  4:0] state;
  wire [  1:0] kind;
  wire [  3:0] outer;
  wire [  3:0] inner;
  wire [  3:0] step;
  wire [  6:0] chain_tag;
  wire [  2:0] chain_left;
  wire [  2:0] inflight;
  wire         stream;

  m46_pair pair (
      .in_clk          (clk),
      .in_rst_n        (rst_n),
      .in_start        (start),
      .in_job_kind     (job_kind),
      .in_job_channel  (job_channel),
      .in_job_base     (job_base),
      .in_job_frac     (job_frac),
      .in_job_sample   (job_sample),
      .in_job_scale    (job_scale),
      .in_job_gain     (job_gain),
      .in_job_last_emit(job_last_emit),
      .in_rd_gnt       (rd_gnt),
      .in_rd_data      (rd_data),
      .in_wr_gnt       (wr_gnt),
      .in_hrd_gnt      (hrd_gnt),
      .in_hrd_data     (hrd_data),
      .in_hwr_gnt      (hwr_gnt),
      .in_err_ready    (err_ready),
      .trigger         (trigger),

      .\gold.u_mac.acc (acc),
      .\gate.u_mac.acc (acc),

      .\gold.value_reg[0] (value_gold[0+:40]),
      .\gold.value_reg[1] (value_gold[40+:40]),
      .\gold.value_reg[2] (value_gold[80+:40]),
      .\gold.value_reg[3] (value_gold[120+:40]),
      .\gold.value_reg[4] (value_gold[160+:40]),
      .\gold.value_reg[5] (value_gold[200+:40]),
      .\gold.value_reg[6] (value_gold[240+:40]),
      .\gold.value_reg[7] (value_gold[280+:40]),
      .\gold.value_reg[8] (value_gold[320+:40]),
      .\gold.value_reg[9] (value_gold[360+:40]),
      .\gold.value_reg[10] (value_gold[400+:40]),
      .\gold.value_reg[11] (value_gold[440+:40]),
      .\gold.value_reg[12] (value_gold[480+:40]),
      .\gold.value_reg[13] (value_gold[520+:40]),
      .\gold.value_reg[14] (value_gold[560+:40]),
      .\gold.value_reg[15] (value_gold[600+:40]),
      .\gate.value_reg[0] (value_gate[0+:40]),
      .\gate.value_reg[1] (value_gate[40+:40]),
      .\gate.value_reg[2] (value_gate[80+:40]),
      .\gate.value_reg[3] (value_gate[120+:40]),
      .\gate.value_reg[4] (value_gate[160+:40]),
      .\gate.value_reg[5] (value_gate[200+:40]),
      .\gate.value_reg[6] (value_gate[240+:40]),
      .\gate.value_reg[7] (value_gate[280+:40]),
      .\gate.value_reg[8] (value_gate[320+:40]),
      .\gate.value_reg[9] (value_gate[360+:40]),
      .\gate.value_reg[10] (value_gate[400+:40]),
      .\gate.value_reg[11] (value_gate[440+:40]),
      .\gate.value_reg[12] (value_gate[480+:40]),
      .\gate.value_reg[13] (value_gate[520+:40]),
      .\gate.value_reg[14] (value_gate[560+:40]),
      .\gate.value_reg[15] (value_gate[600+:40]),

      .\gold.op_valid (op_valid_gold),
      .\gate.op_valid (op_valid_gate),
      .\gold.op_load (op_load_gold),
      .\gate.op_load (op_load_gate),
      .\gold.op_a (op_a_gold),
      .\gate.op_a (op_a_gate),
      .\gold.op_b (op_b_gold),
      .\gate.op_b (op_b_gate),
      .\gold.op_preload (op_preload_gold),
      .\gate.op_preload (op_preload_gate),
      .\gold.op_tag (op_tag_gold),
      .\gate.op_tag (op_tag_gate),

      .\gold.u_mac.s1_valid_reg (stage_valid_gold[0]),
      .\gold.u_mac.s2_valid_reg (stage_valid_gold[1]),
      .\gold.u_mac.s3_valid_reg (stage_valid_gold[2]),
      .\gold.u_mac.s4_valid_reg (stage_valid_gold[3]),
      .\gold.u_mac.res_valid (stage_valid_gold[4]),
      .\gate.u_mac.s1_valid_reg (stage_valid_gate[0]),
      .\gate.u_mac.s2_valid_reg (stage_valid_gate[1]),
      .\gate.u_mac.s3_valid_reg (stage_valid_gate[2]),
      .\gate.u_mac.s4_valid_reg (stage_valid_gate[3]),
      .\gate.u_mac.res_valid (stage_valid_gate[4]),
      .\gold.u_mac.s1_tag_reg (stage_tag_gold[0+:7]),
      .\gold.u_mac.s2_tag_reg (stage_tag_gold[7+:7]),
      .\gold.u_mac.s3_tag_reg (stage_tag_gold[14+:7]),
      .\gold.u_mac.s4_tag_reg (stage_tag_gold[21+:7]),
      .\gold.u_mac.res_tag (stage_tag_gold[28+:7]),
      .\gate.u_mac.s1_tag_reg (stage_tag_gate[0+:7]),
      .\gate.u_mac.s2_tag_reg (stage_tag_gate[7+:7]),
      .\gate.u_mac.s3_tag_reg (stage_tag_gate[14+:7]),
      .\gate.u_mac.s4_tag_reg (stage_tag_gate[21+:7]),
      .\gate.u_mac.res_tag (stage_tag_gate[28+:7]),

      .\gold.state_reg (state),
      .\gold.kind_reg (kind),
      .\gold.outer_reg (outer),
      .\gold.inner_reg (inner),
      .\gold.step_reg (step),
      .\gold.chain_tag_reg (chain_tag),
      .\gold.chain_left_reg (chain_left),
      .\gold.inflight_reg (inflight),
      .\gold.stream_reg (stream)
  );

  // ===========================================================================
  // Written entries
  // ===========================================================================
  // Set where the lane writes a value entry: a V, U or D result of the MAC,
  // or entry 0 when a job starts. A reset clears them all.
  wire       res_valid = stage_valid_gold[4];
  wire [6:0] res_tag = stage_tag_gold[28+:7];
  wire [2:0] res_dest = res_tag[6:4];

  reg [15:0] written_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      written_reg <= 16'd0;
    end else begin
      if (res_valid && (res_dest == DEST_V || res_dest == DEST_U)) begin
        written_reg[res_tag[3:0]] <= 1'b1;
      end
      if (res_valid && res_dest == DEST_D) begin
        written_reg[{3'd0, res_tag[0]}] <= 1'b1;
      end
      if (state == L_IDLE && start) begin
        written_reg[0] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // MAC stages
  // ===========================================================================
  // stage 0 to 3 are s1 to s4, stage 4 the result register
  wire [6:0] stage_tag[0:4];
  wire [4:0] scale_due_0;
  wire [4:0] scale_due_1;

  genvar stage;
  generate
    for (stage = 0; stage < 5; stage = stage + 1) begin : g_stage
      assign stage_tag[stage] = stage_tag_gold[stage*7+:7];
      assign scale_due_0[stage] = stage_valid_gold[stage] &&
          stage_tag[stage][6:4] == DEST_D && !stage_tag[stage][0];
      assign scale_due_1[stage] = stage_valid_gold[stage] &&
          stage_tag[stage][6:4] == DEST_D && stage_tag[stage][0];
    end
  endgenerate

  wire [2:0] in_flight = {2'd0, stage_valid_gold[0]} + {2'd0, stage_valid_gold[1]} +
      {2'd0, stage_valid_gold[2]} + {2'd0, stage_valid_gold[3]} + {2'd0, stage_valid_gold[4]};

  // ===========================================================================
  // Job steps
  // ===========================================================================
  wire       is_direct = kind == `RDN_ASRC_JOB_DIRECT;
  wire       is_spread = kind == `RDN_ASRC_JOB_SPREAD;

  // spread chain: the power in flight and the entries below it
  wire [3:0] power = chain_tag[3:0];
  wire [15:0] below_power = (16'd1 << power) - 16'd2;

  // direct branches: the last product of the previous branch is in MAC
  // stage inner_reg for the first five taps of the next
  wire [3:0] previous = outer - 4'd1;
  wire [15:0] below_previous = (16'd1 << previous) - 16'd1;
  wire [6:0] previous_tag = {DEST_V, previous};
  wire previous_due = (inner <= 4'd4) && stage_valid_gold[inner[2:0]] &&
      stage_tag[inner[2:0]] == previous_tag;

  // ===========================================================================
  // Equivalence
  // ===========================================================================
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @* if (!started) assume (!rst_n);

  always @* begin
    if (started) begin
      // outputs and registers
      assert (!trigger);
      assert (stage_valid_gold == stage_valid_gate);

      // MAC operands
      assert (op_valid_gold == op_valid_gate);
      if (op_valid_gold) begin
        assert (op_load_gold == op_load_gate);
        assert (op_a_gold == op_a_gate);
        assert (op_b_gold == op_b_gate);
        assert (op_preload_gold == op_preload_gate);
        assert (op_tag_gold == op_tag_gate);
      end

      // reads of the value entries
      if (state == L_POWER) assert (written_reg[0]);
      if (state == L_CHAIN && is_direct && chain_left != 3'd0) assert (written_reg[step]);
      if (state == L_BRANCH && !is_direct) assert (written_reg[inner]);
      if (state == L_STORE) assert (written_reg[inner]);

      // sequencer
      assert (stream == (state == L_STREAM || state == L_SUM_WAIT));
      assert (inflight == in_flight);
      if (state != L_IDLE) assert (written_reg[0]);
      if (state == L_POWER) assert (is_spread && outer == 4'd0 && inner == 4'd0);
      if (state == L_CHAIN || state == L_BRANCH) assert (is_direct || is_spread);

      // tap indices inside the twelve taps
      if (state == L_LOAD) assert (inner == 4'd0);
      if (state == L_WRITE) assert (inner <= 4'd11);

      // spread powers
      if (state == L_CHAIN && is_spread) begin
        assert (outer == 4'd0 && inner == 4'd0);
        assert (chain_tag[6:4] == DEST_U && power >= 4'd1 && power <= 4'd5);
        assert (step == power + 4'd1);
        assert ({1'b0, chain_left} == 4'd5 - power);
        assert ((written_reg & below_power) == below_power);
      end
      if (state == L_BRANCH && is_spread) begin
        assert (outer <= 4'd11 && inner <= 4'd5);
        assert (written_reg[5:0] == 6'h3F);
      end

      // direct branches and Horner chain
      if (state == L_BRANCH && is_direct) begin
        assert (outer <= 4'd5 && inner <= 4'd11);
        if (outer != 4'd0) begin
          assert ((written_reg & below_previous) == below_previous);
          assert (written_reg[previous] || previous_due);
        end
      end
      if (state == L_CHAIN && is_direct) begin
        assert (written_reg[4:0] == 5'h1F);
        assert (chain_left <= 3'd5);
        if (chain_left != 3'd0) assert (step == {1'b0, chain_left} - 4'd1);
      end

      // emitted sums scaled
      if (state == L_SCALE) begin
        assert (inner <= 4'd1);
        if (inner == 4'd1) assert (written_reg[0] || (|scale_due_0));
      end
      if (state == L_SCALE_WAIT) begin
        assert (inner == 4'd0);
        assert (written_reg[0] || (|scale_due_0));
        assert (written_reg[1] || (|scale_due_1));
      end
      if (state == L_STORE) begin
        assert (inner <= 4'd1);
        assert (written_reg[1:0] == 2'b11);
      end
    end
  end

  generate
    for (stage = 0; stage < 5; stage = stage + 1) begin : g_stage_check
      always @* begin
        if (started && stage_valid_gold[stage]) begin
          assert (stage_tag[stage] == stage_tag_gate[stage*7+:7]);
        end
      end
    end
  endgenerate

  // value entries, equal once written and at their resets before
  genvar entry;
  generate
    for (entry = 0; entry < 16; entry = entry + 1) begin : g_entry
      always @* begin
        if (started) begin
          if (written_reg[entry]) begin
            assert (value_gold[entry*40+:40] == value_gate[entry*40+:40]);
          end else begin
            assert (value_gold[entry*40+:40] == 40'd0);
            assert (value_gate[entry*40+:40] == ONES);
          end
        end
      end
    end
  endgenerate

endmodule
