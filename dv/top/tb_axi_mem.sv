// =============================================================================
// tb_axi_mem.sv : AXI4 slave memory model with random timing
// =============================================================================
`timescale 1ps / 1ps

module tb_axi_mem #(
    parameter int ID_W   = 4,
    parameter int DATA_W = 128
) (
    input  logic              clk,
    input  logic              rst_n,

    input  logic [ID_W-1:0]   s_axi_awid,
    input  logic [31:0]       s_axi_awaddr,
    input  logic [7:0]        s_axi_awlen,
    input  logic [2:0]        s_axi_awsize,
    input  logic [1:0]        s_axi_awburst,
    input  logic              s_axi_awvalid,
    output logic              s_axi_awready,
    input  logic [DATA_W-1:0] s_axi_wdata,
    input  logic [DATA_W/8-1:0] s_axi_wstrb,
    input  logic              s_axi_wlast,
    input  logic              s_axi_wvalid,
    output logic              s_axi_wready,
    output logic [ID_W-1:0]   s_axi_bid,
    output logic [1:0]        s_axi_bresp,
    output logic              s_axi_bvalid,
    input  logic              s_axi_bready,

    input  logic [ID_W-1:0]   s_axi_arid,
    input  logic [31:0]       s_axi_araddr,
    input  logic [7:0]        s_axi_arlen,
    input  logic [2:0]        s_axi_arsize,
    input  logic [1:0]        s_axi_arburst,
    input  logic              s_axi_arvalid,
    output logic              s_axi_arready,
    output logic [ID_W-1:0]   s_axi_rid,
    output logic [DATA_W-1:0] s_axi_rdata,
    output logic [1:0]        s_axi_rresp,
    output logic              s_axi_rlast,
    output logic              s_axi_rvalid,
    input  logic              s_axi_rready
);

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int IDS        = 1 << ID_W;
  localparam int WORDS      = DATA_W / 32;
  localparam int BYTES      = DATA_W / 8;
  localparam logic [1:0] RESP_OKAY   = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  int unsigned latency_min    = 4;
  int unsigned latency_max    = 40;
  int unsigned ready_percent  = 70;
  int unsigned rvalid_percent = 80;
  int unsigned bvalid_percent = 80;

  // the next error_count bursts that cover error_addr answer SLVERR
  int unsigned error_count;
  logic [31:0] error_addr;
  int unsigned errors_sent;

  // lines from hole_addr that lie outside every aperture answer DECERR to
  // every read
  logic [31:0] hole_addr;
  int unsigned hole_lines;
  int unsigned hole_answers;

  // statistics
  int unsigned reads;
  int unsigned writes;
  int unsigned outstanding;
  int unsigned outstanding_peak;
  int unsigned reordered;
  longint      read_sequence;
  // read bursts per 64-byte line
  int unsigned line_reads[bit [31:0]];

  // ===========================================================================
  // Storage
  // ===========================================================================
  bit [31:0] memory[bit [31:0]];

  function automatic bit [31:0] read_word(input bit [31:0] byte_addr);
    bit [31:0] key;
    key = byte_addr >> 2;
    if (memory.exists(key)) return memory[key];
    return 32'h0;
  endfunction

  function automatic void write_word(input bit [31:0] byte_addr, input bit [31:0] data);
    memory[byte_addr>>2] = data;
  endfunction

  function automatic int unsigned reads_of(input bit [31:0] line);
    return line_reads.exists(line & ~32'h3F) ? line_reads[line & ~32'h3F] : 0;
  endfunction

  function automatic bit holds_line(input bit [31:0] line);
    for (int i = 0; i < 16; i++) if (memory.exists((line >> 2) + i)) return 1;
    return 0;
  endfunction

  function automatic int load_hex(input string path);
    int        file;
    string     line;
    bit [31:0] addr;
    bit [31:0] value;
    file = $fopen(path, "r");
    if (file == 0) return 1;
    addr = 0;
    while (!$feof(file)) begin
      if ($fgets(line, file) == 0) break;
      if (line.len() == 0 || line[0] == "\n" || line[0] == "/" || line[0] == "#") continue;
      if (line[0] == "@") begin
        void'($sscanf(line.substr(1, line.len() - 1), "%h", value));
        addr = value << 2;
      end else if ($sscanf(line, "%h", value) == 1) begin
        memory[addr>>2] = value;
        addr += 4;
      end
    end
    $fclose(file);
    return 0;
  endfunction

  function automatic bit covers(input bit [31:0] addr, input bit [7:0] len, input bit [31:0] target);
    return target >= addr && target < addr + (len + 1) * BYTES;
  endfunction

  // ===========================================================================
  // Read channel
  // ===========================================================================
  typedef struct {
    bit [ID_W-1:0] id;
    bit [31:0]     addr;
    bit [7:0]      len;
    bit [1:0]      resp;
    longint        due;
    longint        order;
  } burst_t;

  burst_t      read_queue[IDS][$];
  longint      cycle;
  int          beat;
  bit          read_busy;
  burst_t      read_now;

  always_ff @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s_axi_arready <= 1'b0;
      s_axi_rvalid  <= 1'b0;
      s_axi_rlast   <= 1'b0;
      s_axi_rid     <= '0;
      s_axi_rdata   <= '0;
      s_axi_rresp   <= RESP_OKAY;
      read_busy     = 0;
      beat          = 0;
      for (int i = 0; i < IDS; i++) read_queue[i].delete();
    end else begin
      // address accepted
      if (s_axi_arvalid && s_axi_arready) begin
        burst_t burst;
        burst.id   = s_axi_arid;
        burst.addr = s_axi_araddr;
        burst.len  = s_axi_arlen;
        burst.resp = RESP_OKAY;
        if (error_count != 0 && covers(s_axi_araddr, s_axi_arlen, error_addr)) begin
          burst.resp = RESP_SLVERR;
          error_count--;
          errors_sent++;
        end
        if (hole_lines != 0 && s_axi_araddr < hole_addr + 64 * hole_lines &&
            s_axi_araddr + (s_axi_arlen + 1) * BYTES > hole_addr) begin
          burst.resp = RESP_DECERR;
          hole_answers++;
        end
        if (line_reads.exists(s_axi_araddr & ~32'h3F)) line_reads[s_axi_araddr & ~32'h3F]++;
        else line_reads[s_axi_araddr & ~32'h3F] = 1;
        burst.due      = cycle + $urandom_range(latency_max, latency_min);
        burst.order = read_sequence++;
        read_queue[s_axi_arid].push_back(burst);
        reads++;
        outstanding++;
        if (outstanding > outstanding_peak) outstanding_peak = outstanding;
      end
      s_axi_arready <= ($urandom_range(99) < ready_percent);

      // beat taken
      if (s_axi_rvalid && s_axi_rready) begin
        s_axi_rvalid <= 1'b0;
        if (s_axi_rlast) begin
          read_busy = 0;
          outstanding--;
        end else begin
          beat++;
        end
      end

      // next beat; bursts of different IDs may complete in any order
      if (!s_axi_rvalid || s_axi_rready) begin
        if (!read_busy) begin
          automatic int candidates[$];
          for (int i = 0; i < IDS; i++) begin
            if (read_queue[i].size() != 0 && read_queue[i][0].due <= cycle) candidates.push_back(i);
          end
          if (candidates.size() != 0) begin
            int pick;
            pick      = candidates[$urandom_range(candidates.size() - 1)];
            read_now  = read_queue[pick].pop_front();
            for (int i = 0; i < IDS; i++) begin
              if (read_queue[i].size() != 0 && read_queue[i][0].order < read_now.order) begin
                reordered++;
                break;
              end
            end
            read_busy = 1;
            beat      = 0;
          end
        end
        if (read_busy && $urandom_range(99) < rvalid_percent) begin
          bit [31:0] base;
          base = read_now.addr + beat * BYTES;
          for (int w = 0; w < WORDS; w++) s_axi_rdata[32*w+:32] <= read_word(base + 4 * w);
          s_axi_rvalid <= 1'b1;
          s_axi_rid    <= read_now.id;
          s_axi_rresp  <= read_now.resp;
          s_axi_rlast  <= (beat == read_now.len);
        end
      end
    end
  end

  // ===========================================================================
  // Write channels
  // ===========================================================================
  typedef struct {
    bit [ID_W-1:0] id;
    bit [31:0]     addr;
    bit [7:0]      len;
  } write_t;

  write_t write_queue[$];
  burst_t response_queue[IDS][$];
  int     write_beat;

  always @(posedge clk) begin
    if (!rst_n) begin
      s_axi_awready <= 1'b0;
      s_axi_wready  <= 1'b0;
      s_axi_bvalid  <= 1'b0;
      s_axi_bid     <= '0;
      s_axi_bresp   <= RESP_OKAY;
      write_queue.delete();
      write_beat = 0;
      for (int i = 0; i < IDS; i++) response_queue[i].delete();
    end else begin
      if (s_axi_awvalid && s_axi_awready) begin
        write_t request;
        request.id   = s_axi_awid;
        request.addr = s_axi_awaddr;
        request.len  = s_axi_awlen;
        write_queue.push_back(request);
        outstanding++;
        if (outstanding > outstanding_peak) outstanding_peak = outstanding;
      end
      s_axi_awready <= ($urandom_range(99) < ready_percent);

      // data beats follow the address order
      if (s_axi_wvalid && s_axi_wready) begin
        if (write_queue.size() == 0) begin
          $error("tb_axi_mem: write data before its address");
        end else begin
          bit [31:0] base;
          base = write_queue[0].addr + write_beat * BYTES;
          for (int b = 0; b < BYTES; b++) begin
            if (s_axi_wstrb[b]) begin
              bit [31:0] word;
              word = read_word(base + b);
              word[8*((base+b)%4)+:8] = s_axi_wdata[8*b+:8];
              write_word(base + b, word);
            end
          end
          if (s_axi_wlast != (write_beat == write_queue[0].len)) begin
            $error("tb_axi_mem: WLAST on beat %0d of a %0d-beat burst", write_beat,
                   write_queue[0].len + 1);
          end
          if (s_axi_wlast) begin
            burst_t response;
            response.id   = write_queue[0].id;
            response.addr = write_queue[0].addr;
            response.len  = write_queue[0].len;
            response.resp = RESP_OKAY;
            if (error_count != 0 && covers(write_queue[0].addr, write_queue[0].len, error_addr)) begin
              response.resp = RESP_SLVERR;
              error_count--;
              errors_sent++;
            end
            response.due = cycle + $urandom_range(latency_max / 2, 1);
            response_queue[write_queue[0].id].push_back(response);
            void'(write_queue.pop_front());
            write_beat = 0;
            writes++;
          end else begin
            write_beat++;
          end
        end
      end
      // data is taken only behind an accepted address, as a slave may
      // choose; a master that sends W first waits for AWREADY
      s_axi_wready <= ($urandom_range(99) < ready_percent) && write_queue.size() != 0;

      if (s_axi_bvalid && s_axi_bready) begin
        s_axi_bvalid <= 1'b0;
        outstanding--;
      end
      if (!s_axi_bvalid || s_axi_bready) begin
        automatic int candidates[$];
        for (int i = 0; i < IDS; i++) begin
          if (response_queue[i].size() != 0 && response_queue[i][0].due <= cycle) candidates.push_back(i);
        end
        if (candidates.size() != 0 && $urandom_range(99) < bvalid_percent) begin
          burst_t response;
          response = response_queue[candidates[$urandom_range(candidates.size() - 1)]].pop_front();
          s_axi_bvalid <= 1'b1;
          s_axi_bid    <= response.id;
          s_axi_bresp  <= response.resp;
        end
      end
    end
  end

  // ===========================================================================
  // Master protocol checks
  // ===========================================================================
  property p_hold(valid, ready, payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(payload);
  endproperty

  a_ar_hold : assert property (p_hold(s_axi_arvalid, s_axi_arready,
                                      {s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst}))
  else $error("tb_axi_mem: AR changed before ARREADY");
  a_aw_hold : assert property (p_hold(s_axi_awvalid, s_axi_awready,
                                      {s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst}))
  else $error("tb_axi_mem: AW changed before AWREADY");
  a_w_hold : assert property (p_hold(s_axi_wvalid, s_axi_wready, {s_axi_wdata, s_axi_wstrb, s_axi_wlast}))
  else $error("tb_axi_mem: W changed before WREADY");

  a_ar_size : assert property (@(posedge clk) disable iff (!rst_n)
                               s_axi_arvalid |-> s_axi_arsize == 3'd4 && s_axi_arburst == 2'b01)
  else $error("tb_axi_mem: read burst not 16-byte INCR");
  a_ar_align : assert property (@(posedge clk) disable iff (!rst_n)
                                s_axi_arvalid |-> s_axi_araddr[3:0] == 4'h0)
  else $error("tb_axi_mem: read address not 16-byte aligned");
  a_outstanding : assert property (@(posedge clk) disable iff (!rst_n) outstanding <= 8)
  else $error("tb_axi_mem: more than eight transactions outstanding");

endmodule
