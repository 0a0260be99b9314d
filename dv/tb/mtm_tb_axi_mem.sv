// AXI4 packet buffer memory

module mtm_tb_axi_mem (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         awvalid,
    output logic         awready,
    input  logic [  3:0] awid,
    input  logic [ 31:0] awaddr,
    input  logic [  7:0] awlen,
    input  logic [  2:0] awsize,
    input  logic [  1:0] awburst,
    input  logic         wvalid,
    output logic         wready,
    input  logic [127:0] wdata,
    input  logic [ 15:0] wstrb,
    input  logic         wlast,
    output logic         bvalid,
    input  logic         bready,
    output logic [  3:0] bid,
    output logic [  1:0] bresp,
    input  logic         arvalid,
    output logic         arready,
    input  logic [  3:0] arid,
    input  logic [ 31:0] araddr,
    input  logic [  7:0] arlen,
    input  logic [  2:0] arsize,
    input  logic [  1:0] arburst,
    output logic         rvalid,
    input  logic         rready,
    output logic [  3:0] rid,
    output logic [127:0] rdata,
    output logic [  1:0] rresp,
    output logic         rlast
);
  import mtm_tb_pkg::*;

  localparam longint unsigned WINDOW = 64'h80_0000;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam logic [1:0] DECERR = 2'b11;

  typedef struct packed {
    longint      ready_cycle;
    logic [31:0] addr;
    logic [7:0]  len;
  } burst_t;

  typedef struct packed {
    logic [127:0] data;
    logic [15:0]  strb;
    logic         last;
  } wbeat_t;

  // Settings
  int unsigned     seed;
  logic [31:0]     base = 32'h8000_0000;
  int unsigned     read_latency = 96;
  int unsigned     write_latency = 32;
  int unsigned     stall_percent = 0;
  bit              strict_reads;

  // Contents, one word per 16 bytes
  logic [127:0]    words[longint unsigned];
  int unsigned     write_pending[longint unsigned];

  // Transactions in flight
  burst_t          aw_queue[$];
  wbeat_t          w_queue[$];
  burst_t          b_queue[$];
  logic [1:0]      b_resp_queue[$];
  burst_t          ar_queue[$];
  int unsigned     w_beat;
  int unsigned     r_beat;

  // Error injection, by absolute beat or response number
  logic [1:0]      read_error_at[longint unsigned];
  bit              write_error_at[longint unsigned];
  longint unsigned read_beats_decided;
  longint unsigned write_responses_decided;

  // Stall state per channel
  bit aw_stall, w_stall, ar_stall, b_stall, r_stall;
  bit b_drawn, r_drawn;
  bit b_on, r_on;
  logic [1:0] r_resp_current;

  // Counters
  longint unsigned aw_bursts;
  longint unsigned ar_bursts;
  longint unsigned w_beats;
  longint unsigned r_beats;
  longint unsigned b_responses;
  longint unsigned read_errors_sent;
  longint unsigned write_errors_sent;
  longint unsigned stalls[5];

  initial begin
    awready = 1'b0;
    wready  = 1'b0;
    bvalid  = 1'b0;
    bid     = '0;
    bresp   = '0;
    arready = 1'b0;
    rvalid  = 1'b0;
    rid     = '0;
    rdata   = '0;
    rresp   = '0;
    rlast   = 1'b0;
  end

  function automatic int unsigned outstanding();
    return aw_queue.size() + w_queue.size() + b_queue.size() + ar_queue.size();
  endfunction

  // Stall exactly one beat in every block of 100/stall_percent beats, at a random place
  // in the block, so that a measuring window sees the stated share and not a draw that
  // happens to run high
  int unsigned block_position[5];
  int unsigned block_stall[5];

  function automatic bit draw_stall(input int unsigned channel);
    int unsigned block;
    bit stall;
    if (stall_percent == 0) return 1'b0;
    block = (stall_percent >= 100) ? 1 : 100 / stall_percent;
    if (block_position[channel] == 0) block_stall[channel] = $urandom_range(0, block - 1);
    stall = (block_position[channel] == block_stall[channel]);
    block_position[channel] = (block_position[channel] + 1) % block;
    return stall;
  endfunction

  task automatic inject_read_error(input int unsigned n, input logic [1:0] response = SLVERR);
    read_error_at[read_beats_decided+longint'(n)] = response;
  endtask

  task automatic inject_write_error(input int unsigned n);
    write_error_at[write_responses_decided+longint'(n)] = 1'b1;
  endtask

  function automatic logic [127:0] read_word(input longint unsigned index);
    if (!words.exists(index)) words[index] = {$urandom(), $urandom(), $urandom(), $urandom()};
    return words[index];
  endfunction

  // Check one burst request against the rules of the packet buffer
  function automatic bit burst_ok(input string channel, input logic [3:0] id, input logic [31:0] addr,
                                  input logic [7:0] len, input logic [2:0] size,
                                  input logic [1:0] burst);
    longint unsigned first = 64'(addr);
    longint unsigned last = first + 16 * (64'(len) + 1) - 1;
    bit ok = 1'b1;
    string where = $sformatf("%s addr 0x%08h len %0d", channel, addr, len);

    if (id != 4'd0) begin
      fail($sformatf("%s: ID %0d, expected 0", where, id));
      ok = 1'b0;
    end
    if (size != 3'd4 || burst != 2'b01) begin
      fail($sformatf("%s: size %0d burst %0d, expected 16-byte INCR", where, size, burst));
      ok = 1'b0;
    end
    if (len > 8'd15) begin
      fail($sformatf("%s: more than 16 beats", where));
      ok = 1'b0;
    end
    if (addr[3:0] != 4'd0) begin
      fail($sformatf("%s: not aligned to 16 bytes", where));
      ok = 1'b0;
    end
    if ((first >> 8) != (last >> 8)) begin
      fail($sformatf("%s: crosses a 256-byte buffer", where));
      ok = 1'b0;
    end
    if (first < 64'(base) || last >= 64'(base) + WINDOW) begin
      fail($sformatf("%s: outside the 8 MB buffer at 0x%08h", where, base));
      ok = 1'b0;
    end
    return ok;
  endfunction

  task automatic clear();
    aw_queue.delete();
    w_queue.delete();
    b_queue.delete();
    b_resp_queue.delete();
    ar_queue.delete();
    write_pending.delete();
    w_beat = 0;
    r_beat = 0;
    {aw_stall, w_stall, ar_stall, b_stall, r_stall} = '0;
    {b_drawn, r_drawn, b_on, r_on} = '0;
    awready <= 1'b0;
    wready  <= 1'b0;
    bvalid  <= 1'b0;
    arready <= 1'b0;
    rvalid  <= 1'b0;
    rlast   <= 1'b0;
  endtask

  // One clock edge of the memory
  task automatic step();
    if (!rst_n) begin
      clear();
      return;
    end

    // Take read requests first, so that a read racing a write response is caught
    if (arvalid && arready) begin
      ar_bursts++;
      if (burst_ok("AR", arid, araddr, arlen, arsize, arburst)) begin
        for (int unsigned i = 0; i <= arlen; i++) begin
          longint unsigned index = 64'(araddr >> 4) + 64'(i);
          if (write_pending.exists(index))
            fail($sformatf("AR addr 0x%08h len %0d reads word 0x%08h before its write response",
                           araddr, arlen, index << 4));
          else if (strict_reads && !words.exists(index))
            fail($sformatf("AR addr 0x%08h len %0d reads word 0x%08h, which was never written",
                           araddr, arlen, index << 4));
        end
      end
      ar_queue.push_back('{now_cycle() + longint'(read_latency), araddr, arlen});
      ar_stall = draw_stall(0);
    end else if (arvalid && !arready) begin
      ar_stall = 1'b0;
      stalls[0]++;
    end

    // Take write requests and data
    if (awvalid && awready) begin
      aw_bursts++;
      void'(burst_ok("AW", awid, awaddr, awlen, awsize, awburst));
      for (int unsigned i = 0; i <= awlen; i++) begin
        longint unsigned index = 64'(awaddr >> 4) + 64'(i);
        if (write_pending.exists(index)) write_pending[index]++;
        else write_pending[index] = 1;
      end
      aw_queue.push_back('{now_cycle(), awaddr, awlen});
      aw_stall = draw_stall(1);
    end else if (awvalid && !awready) begin
      aw_stall = 1'b0;
      stalls[1]++;
    end

    if (wvalid && wready) begin
      w_beats++;
      w_queue.push_back('{wdata, wstrb, wlast});
      w_stall = draw_stall(2);
    end else if (wvalid && !wready) begin
      w_stall = 1'b0;
      stalls[2]++;
    end

    // Retire the write response taken at this edge
    if (b_on && bready) begin
      burst_t done = b_queue.pop_front();
      void'(b_resp_queue.pop_front());
      for (int unsigned i = 0; i <= done.len; i++) begin
        longint unsigned index = 64'(done.addr >> 4) + 64'(i);
        if (write_pending.exists(index)) begin
          if (write_pending[index] <= 1) write_pending.delete(index);
          else write_pending[index]--;
        end
      end
      b_responses++;
      b_on = 1'b0;
      b_drawn = 1'b0;
    end

    // Retire the read beat taken at this edge
    if (r_on && rready) begin
      r_beats++;
      if (r_resp_current != OKAY) read_errors_sent++;
      r_on = 1'b0;
      r_drawn = 1'b0;
      if (r_beat == 32'(ar_queue[0].len)) begin
        void'(ar_queue.pop_front());
        r_beat = 0;
      end else r_beat++;
    end

    // Apply write data to memory in burst order
    while (aw_queue.size() != 0 && w_queue.size() != 0) begin
      burst_t burst = aw_queue[0];
      wbeat_t beat = w_queue.pop_front();
      longint unsigned index = 64'(burst.addr >> 4) + 64'(w_beat);
      logic [127:0] word = read_word(index);
      for (int lane = 0; lane < 16; lane++) if (beat.strb[lane]) word[8*lane+:8] = beat.data[8*lane+:8];
      words[index] = word;
      if (beat.last != (w_beat == 32'(burst.len)))
        fail($sformatf("W beat %0d of AW addr 0x%08h len %0d has WLAST %0d", w_beat, burst.addr,
                       burst.len, beat.last));
      if (w_beat == 32'(burst.len)) begin
        logic [1:0] resp = OKAY;
        if (write_error_at.exists(write_responses_decided)) begin
          resp = SLVERR;
          write_error_at.delete(write_responses_decided);
          write_errors_sent++;
          note($sformatf("memory: SLVERR on the write response of addr 0x%08h", burst.addr));
        end
        write_responses_decided++;
        burst.ready_cycle = now_cycle() + longint'(write_latency);
        b_queue.push_back(burst);
        b_resp_queue.push_back(resp);
        void'(aw_queue.pop_front());
        w_beat = 0;
      end else w_beat++;
    end

    // Offer the next write response
    if (!b_on && b_queue.size() != 0 && b_queue[0].ready_cycle <= now_cycle() + 1) begin
      if (!b_drawn) begin
        b_drawn = 1'b1;
        b_stall = draw_stall(3);
      end
      if (b_stall) begin
        b_stall = 1'b0;
        stalls[3]++;
      end
      else begin
        b_on = 1'b1;
        bresp <= b_resp_queue[0];
      end
    end

    // Offer the next read beat
    if (!r_on && ar_queue.size() != 0 && ar_queue[0].ready_cycle <= now_cycle() + 1) begin
      if (!r_drawn) begin
        r_drawn = 1'b1;
        r_stall = draw_stall(4);
      end
      if (r_stall) begin
        r_stall = 1'b0;
        stalls[4]++;
      end
      else begin
        burst_t burst = ar_queue[0];
        r_on = 1'b1;
        r_resp_current = OKAY;
        if (read_error_at.exists(read_beats_decided)) begin
          r_resp_current = read_error_at[read_beats_decided];
          read_error_at.delete(read_beats_decided);
          note($sformatf("memory: %s on read beat %0d of addr 0x%08h",
                         (r_resp_current == SLVERR) ? "SLVERR" : "DECERR", r_beat, burst.addr));
        end
        read_beats_decided++;
        rdata <= read_word(64'(burst.addr >> 4) + 64'(r_beat));
        rresp <= r_resp_current;
        rlast <= (r_beat == 32'(burst.len));
      end
    end

    awready <= !aw_stall;
    wready  <= !w_stall;
    arready <= !ar_stall;
    bvalid  <= b_on;
    rvalid  <= r_on;
  endtask

  initial begin
    @(posedge clk);
    void'($urandom(seed));
    forever begin
      @(posedge clk);
      step();
    end
  end

endmodule
