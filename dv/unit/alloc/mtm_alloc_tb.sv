// Buffer allocator test

`timescale 1ns / 1ps

module mtm_alloc_tb #(
    parameter int BUF_W = 6
);

  localparam int TOTAL = 1 << BUF_W;
  localparam int MAX_CHAIN = 36;
  localparam int WATCHDOG = 4000000;
  localparam int FREE = 0;
  localparam int HELD = 1;
  localparam int LEAKED = 2;
  localparam int WORD_W = BUF_W + $clog2(BUF_W + $clog2(BUF_W + 1) + 1) + 1;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic             rst_n;
  logic             dp_rst;
  wire              init_done;
  wire              fatal;
  wire  [  BUF_W:0] free_count;
  wire              ab_valid;
  logic             ab_ready;
  wire  [BUF_W-1:0] ab_buffer;
  logic             lw_valid;
  wire              lw_ready;
  logic [BUF_W-1:0] lw_buffer;
  logic [BUF_W-1:0] lw_next;
  logic             cr_valid;
  wire              cr_ready;
  logic [BUF_W-1:0] cr_head;
  logic [      5:0] cr_count;
  logic [BUF_W-1:0] cr_tail;
  logic             cr_tail_valid;
  logic             nb_req_valid;
  wire              nb_req_ready;
  logic [BUF_W-1:0] nb_req_buffer;
  wire              nb_rsp_valid;
  wire  [BUF_W-1:0] nb_rsp_next;
  wire              nb_rsp_error;

  mtm_alloc #(
      .BUF_W(BUF_W)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .dp_rst       (dp_rst),
      .init_done    (init_done),
      .fatal        (fatal),
      .free_count   (free_count),
      .ab_valid     (ab_valid),
      .ab_ready     (ab_ready),
      .ab_buffer    (ab_buffer),
      .lw_valid     (lw_valid),
      .lw_ready     (lw_ready),
      .lw_buffer    (lw_buffer),
      .lw_next      (lw_next),
      .cr_valid     (cr_valid),
      .cr_ready     (cr_ready),
      .cr_head      (cr_head),
      .cr_count     (cr_count),
      .cr_tail      (cr_tail),
      .cr_tail_valid(cr_tail_valid),
      .nb_req_valid (nb_req_valid),
      .nb_req_ready (nb_req_ready),
      .nb_req_buffer(nb_req_buffer),
      .nb_rsp_valid (nb_rsp_valid),
      .nb_rsp_next  (nb_rsp_next),
      .nb_rsp_error (nb_rsp_error),
      .sc_req_valid (1'b0),
      .sc_req_ready (),
      .sc_req_index ('0),
      .sc_rsp_valid (),
      .sc_rsp_single(),
      .sc_rsp_double(),
      .inject_arm   (1'b0),
      .inject_double(1'b0),
      .inject_done  (),
      .walk_error_valid (),
      .walk_error_buffer()
  );

  // Reference model of buffer ownership and links
  int state[TOTAL];
  int link_model[TOTAL];
  int errors = 0;
  int cycle = 0;
  int epoch = 0;

  // Chains held by the test, by head, with their length
  int held_head[$];
  int held_length[$];

  // Requests waiting on each channel
  int alloc_want = 0;
  int taken[$];
  int lw_queue_buffer[$];
  int lw_queue_next[$];
  int cr_queue_head[$];
  int cr_queue_count[$];
  int cr_queue_tail[$];
  bit cr_queue_tail_valid[$];
  bit cr_queue_leak[$];
  int nb_queue[$];
  int nb_expect_next[$];
  bit nb_expect_error[$];
  int gap_percent = 30;

  function automatic void fail(string text);
    $error("%s", text);
    errors++;
  endfunction

  function automatic int model_free();
    int count = 0;
    for (int index = 0; index < TOTAL; index++) begin
      if (state[index] == FREE) count++;
    end
    return count;
  endfunction

  function automatic void model_reset();
    for (int index = 0; index < TOTAL; index++) begin
      state[index] = FREE;
      link_model[index] = -1;
    end
    held_head.delete();
    held_length.delete();
    taken.delete();
    lw_queue_buffer.delete();
    lw_queue_next.delete();
    cr_queue_head.delete();
    cr_queue_count.delete();
    cr_queue_tail.delete();
    cr_queue_tail_valid.delete();
    cr_queue_leak.delete();
    nb_queue.delete();
    nb_expect_next.delete();
    nb_expect_error.delete();
    alloc_want = 0;
  endfunction

  function automatic bit pass_gap();
    return $urandom_range(99) >= gap_percent;
  endfunction

  // Drive every channel and follow the model at each edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      fail("watchdog expired");
      $display("TEST FAILED");
      $finish;
    end

    if (!rst_n || dp_rst) begin
      ab_ready     <= 1'b0;
      lw_valid     <= 1'b0;
      cr_valid     <= 1'b0;
      nb_req_valid <= 1'b0;
    end else begin
      // Take buffers
      if (ab_valid && ab_ready) begin
        if (state[ab_buffer] != FREE) begin
          fail($sformatf("buffer %0d handed out while not free", ab_buffer));
        end
        state[ab_buffer] = HELD;
        taken.push_back(ab_buffer);
        alloc_want--;
      end
      ab_ready <= (alloc_want > (ab_valid && ab_ready)) && pass_gap();

      // Write links
      if (lw_valid && lw_ready) begin
        link_model[lw_buffer] = lw_next;
        void'(lw_queue_buffer.pop_front());
        void'(lw_queue_next.pop_front());
      end
      if ((!lw_valid || lw_ready) && lw_queue_buffer.size() != 0 && pass_gap()) begin
        lw_valid  <= 1'b1;
        lw_buffer <= lw_queue_buffer[0];
        lw_next   <= lw_queue_next[0];
      end else if (lw_valid && lw_ready) begin
        lw_valid <= 1'b0;
      end

      // Return chains
      if (cr_valid && cr_ready) begin
        automatic int at = cr_queue_head[0];
        for (int step = 0; step < cr_queue_count[0]; step++) begin
          if (state[at] != HELD) fail($sformatf("returned buffer %0d is not held", at));
          state[at] = cr_queue_leak[0] ? LEAKED : FREE;
          at = link_model[at];
        end
        void'(cr_queue_head.pop_front());
        void'(cr_queue_count.pop_front());
        void'(cr_queue_tail.pop_front());
        void'(cr_queue_tail_valid.pop_front());
        void'(cr_queue_leak.pop_front());
      end
      if ((!cr_valid || cr_ready) && cr_queue_head.size() != 0 && pass_gap()) begin
        cr_valid      <= 1'b1;
        cr_head       <= cr_queue_head[0];
        cr_count      <= cr_queue_count[0];
        cr_tail       <= cr_queue_tail[0];
        cr_tail_valid <= cr_queue_tail_valid[0];
      end else if (cr_valid && cr_ready) begin
        cr_valid <= 1'b0;
      end

      // Read next pointers
      if (nb_req_valid && nb_req_ready) begin
        void'(nb_queue.pop_front());
      end
      if ((!nb_req_valid || nb_req_ready) && nb_queue.size() != 0 && pass_gap()) begin
        nb_req_valid  <= 1'b1;
        nb_req_buffer <= nb_queue[0];
      end else if (nb_req_valid && nb_req_ready) begin
        nb_req_valid <= 1'b0;
      end

      // Check next-pointer answers in order
      if (nb_rsp_valid) begin
        if (nb_expect_next.size() == 0) begin
          fail("next-buffer answer without a request");
        end else begin
          automatic int next = nb_expect_next.pop_front();
          automatic bit bad = nb_expect_error.pop_front();
          if (nb_rsp_error !== bad) begin
            fail($sformatf("next-buffer error %b, expected %b", nb_rsp_error, bad));
          end else if (!bad && nb_rsp_next !== next[BUF_W-1:0]) begin
            fail($sformatf("next buffer %0d, expected %0d", nb_rsp_next, next));
          end
        end
      end
    end
  end

  task automatic step(int cycles = 1);
    repeat (cycles) @(posedge clk);
  endtask

  // Take a chain of buffers and link it
  task automatic take_chain(int length);
    int chain[$];
    int start = epoch;
    alloc_want += length;
    while (taken.size() < length && epoch == start) step();
    if (epoch != start) return;
    for (int index = 0; index < length; index++) chain.push_back(taken.pop_front());
    for (int index = 0; index + 1 < length; index++) begin
      lw_queue_buffer.push_back(chain[index]);
      lw_queue_next.push_back(chain[index+1]);
    end
    while ((lw_queue_buffer.size() != 0 || lw_valid) && epoch == start) step();
    step(2);
    if (epoch != start) return;
    held_head.push_back(chain[0]);
    held_length.push_back(length);
  endtask

  function automatic int chain_tail(int head, int length);
    int at = head;
    for (int index = 1; index < length; index++) at = link_model[at];
    return at;
  endfunction

  // Return a held chain, with or without its tail
  task automatic return_chain(int position, bit with_tail, bit leak = 1'b0);
    int head = held_head[position];
    int length = held_length[position];
    held_head.delete(position);
    held_length.delete(position);
    cr_queue_head.push_back(head);
    cr_queue_count.push_back(length);
    cr_queue_tail.push_back(with_tail ? chain_tail(head, length) : $urandom_range(TOTAL - 1));
    cr_queue_tail_valid.push_back(with_tail);
    cr_queue_leak.push_back(leak);
  endtask

  // Ask for the link of one buffer of a held chain
  task automatic read_next(int position, bit bad = 1'b0, int offset = -1);
    int at = held_head[position];
    int length = held_length[position];
    if (length < 2) return;
    if (offset < 0) offset = $urandom_range(length - 2);
    for (int index = 0; index < offset; index++) at = link_model[at];
    nb_queue.push_back(at);
    nb_expect_next.push_back(link_model[at]);
    nb_expect_error.push_back(bad);
  endtask

  task automatic wait_quiet();
    int start = epoch;
    while ((cr_queue_head.size() != 0 || cr_valid || nb_queue.size() != 0 || nb_req_valid ||
            nb_expect_next.size() != 0 || lw_queue_buffer.size() != 0 || lw_valid) &&
           epoch == start) begin
      step();
    end
    step(8 * MAX_CHAIN);
  endtask

  task automatic check_count(string where);
    wait_quiet();
    if (free_count !== model_free()) begin
      fail($sformatf("%s: free_count %0d, model %0d", where, free_count, model_free()));
    end
    $display("[%0d] %s: free_count %0d matches", cycle, where, free_count);
  endtask

  // Flip bits of one link word in the RAM model
  task automatic corrupt_link(int buffer, int flips);
    int first = $urandom_range(WORD_W - 1);
    int second = (first + 1 + $urandom_range(WORD_W - 2)) % WORD_W;
    dut.u_link_ram.g_flops.mem[buffer][first] = ~dut.u_link_ram.g_flops.mem[buffer][first];
    if (flips > 1) begin
      dut.u_link_ram.g_flops.mem[buffer][second] = ~dut.u_link_ram.g_flops.mem[buffer][second];
    end
  endtask

  task automatic random_traffic(int operations);
    for (int index = 0; index < operations; index++) begin
      int choice = $urandom_range(99);
      int room = model_free() - alloc_want;
      if (choice < 40 && room > 0) begin
        int most = (room < MAX_CHAIN) ? room : MAX_CHAIN;
        int length = ($urandom_range(3) == 0) ? 1 : 1 + $urandom_range(most - 1);
        take_chain(length);
      end else if (choice < 75 && held_head.size() != 0) begin
        return_chain($urandom_range(held_head.size() - 1), $urandom_range(1));
      end else if (held_head.size() != 0) begin
        read_next($urandom_range(held_head.size() - 1));
      end
      step($urandom_range(3));
    end
  endtask

  // Take every free buffer, check none is lost, and give them all back
  task automatic drain_and_refill(string where);
    int want;
    wait_quiet();
    want = model_free();
    while (want > 0) begin
      int length = (want < MAX_CHAIN) ? want : 1 + $urandom_range(MAX_CHAIN - 1);
      take_chain(length);
      want -= length;
    end
    step(100);
    if (ab_valid) fail($sformatf("%s: a buffer is offered with the list empty", where));
    if (free_count !== 0) fail($sformatf("%s: free_count %0d with the list empty", where,
                                         free_count));
    $display("[%0d] %s: list empty, every free buffer taken once", cycle, where);

    // Recover from empty with one returned chain
    return_chain(0, 1'b1);
    take_chain(1);
    while (held_head.size() != 0) return_chain(0, $urandom_range(1));
    check_count({where, " refill"});
  endtask

  task automatic reset_block(bit datapath);
    epoch++;
    @(posedge clk);
    if (datapath) begin
      dp_rst <= 1'b1;
      @(posedge clk);
      dp_rst <= 1'b0;
    end else begin
      rst_n <= 1'b0;
      repeat (3) @(posedge clk);
      rst_n <= 1'b1;
    end
    model_reset();
    epoch++;
    @(posedge clk);
    if (init_done) fail("init_done still high after reset");
    while (!init_done) @(posedge clk);
    if (free_count !== TOTAL) fail($sformatf("free_count %0d after init", free_count));
    if (fatal) fail("fatal after init");
    $display("[%0d] init done after %s reset", cycle, datapath ? "datapath" : "full");
  endtask

  initial begin
    int victim;

    rst_n = 1'b0;
    dp_rst = 1'b0;
    ab_ready = 1'b0;
    lw_valid = 1'b0;
    cr_valid = 1'b0;
    nb_req_valid = 1'b0;
    model_reset();
    $display("allocator test, %0d buffers", TOTAL);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    while (!init_done) @(posedge clk);
    if (free_count !== TOTAL) fail($sformatf("free_count %0d after init", free_count));
    $display("[%0d] init done", cycle);

    // Random allocation, returns and next-buffer reads
    random_traffic(300);
    check_count("random traffic");

    // Recycling of single buffers at full rate
    while (held_head.size() != 0 && model_free() < 2) return_chain(0, 1'b1);
    wait_quiet();
    gap_percent = 0;
    for (int index = 0; index < 200; index++) begin
      take_chain(1);
      return_chain(held_head.size() - 1, $urandom_range(1));
    end
    gap_percent = 30;
    check_count("recycling");

    // Empty list and recovery
    drain_and_refill("empty list");

    // Single-bit upset in a link is corrected
    take_chain(8);
    victim = held_head[held_head.size()-1];
    corrupt_link(victim, 1);
    read_next(held_head.size() - 1, 1'b0, 0);
    return_chain(held_head.size() - 1, 1'b0);
    check_count("single-bit link error");

    // Double-bit upset stops the tail walk and leaves the chain
    take_chain(6);
    victim = link_model[held_head[held_head.size()-1]];
    corrupt_link(victim, 2);
    read_next(held_head.size() - 1, 1'b1, 1);
    return_chain(held_head.size() - 1, 1'b0, 1'b1);
    check_count("walk stopped at a bad link");
    if (fatal) fail("fatal raised for a bad link outside the free list");
    random_traffic(100);
    check_count("traffic after leak");

    // Datapath reset in mid-traffic
    fork
      random_traffic(1000);
      begin
        step(200 + $urandom_range(300));
        reset_block(1'b1);
      end
    join
    random_traffic(200);
    drain_and_refill("after datapath reset");

    // Full reset in mid-traffic
    fork
      random_traffic(1000);
      begin
        step(200 + $urandom_range(300));
        reset_block(1'b0);
      end
    join
    random_traffic(200);
    check_count("after full reset");

    // Double-bit upset in a free-list word is fatal
    reset_block(1'b0);
    corrupt_link(TOTAL - 3, 2);
    alloc_want = TOTAL;
    step(20 * TOTAL);
    if (!fatal) fail("no fatal after a bad free-list word");
    if (taken.size() >= TOTAL - 1) fail($sformatf("%0d buffers handed out past a bad word",
                                                  taken.size()));
    $display("[%0d] fatal after %0d buffers", cycle, taken.size());
    reset_block(1'b0);
    random_traffic(200);
    drain_and_refill("after fatal");

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
