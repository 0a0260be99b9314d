// Free list engine test

module mtm_freelist_tb #(
    parameter integer IDX_W        = 6,
    parameter integer COUNT        = 1 << IDX_W,
    parameter integer PREFETCH     = 16,
    parameter integer RETURN_DEPTH = 8,
    parameter integer CYCLES       = 40000
);

  localparam integer COUNT_W = IDX_W + 1;
  localparam integer MAX_CHAIN = 12;
  localparam integer MAX_LATENCY = 4;

  localparam integer FREE = 0;
  localparam integer HELD = 1;
  localparam integer RETURNING = 2;
  localparam integer ABANDONED = 3;

  reg clk = 1'b0;
  always #5 clk = ~clk;

  reg                rst_n;
  wire               init_done;
  wire               fatal;
  wire [COUNT_W-1:0] free_count;
  wire               m_valid;
  reg                m_ready;
  wire [  IDX_W-1:0] m_index;
  reg                s_valid;
  wire               s_ready;
  reg  [  IDX_W-1:0] s_head;
  reg  [  IDX_W-1:0] s_tail;
  reg  [COUNT_W-1:0] s_count;
  wire               mem_req_valid;
  reg                mem_req_ready;
  wire               mem_req_write;
  wire [  IDX_W-1:0] mem_req_addr;
  wire [  IDX_W-1:0] mem_req_link;
  reg                mem_rsp_valid;
  reg  [  IDX_W-1:0] mem_rsp_link;
  reg                mem_rsp_error;

  mtm_freelist #(
      .IDX_W       (IDX_W),
      .COUNT       (COUNT),
      .PREFETCH    (PREFETCH),
      .RETURN_DEPTH(RETURN_DEPTH)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (init_done),
      .fatal        (fatal),
      .free_count   (free_count),
      .m_valid      (m_valid),
      .m_ready      (m_ready),
      .m_index      (m_index),
      .s_valid      (s_valid),
      .s_ready      (s_ready),
      .s_head       (s_head),
      .s_tail       (s_tail),
      .s_count      (s_count),
      .mem_req_valid(mem_req_valid),
      .mem_req_ready(mem_req_ready),
      .mem_req_write(mem_req_write),
      .mem_req_addr (mem_req_addr),
      .mem_req_link (mem_req_link),
      .mem_rsp_valid(mem_rsp_valid),
      .mem_rsp_link (mem_rsp_link),
      .mem_rsp_error(mem_rsp_error)
  );

  // Owner model: link RAM, random grants, answers after a random latency
  reg     [IDX_W-1:0] link_ram        [0:COUNT-1];
  integer             response_due    [        $];
  reg     [IDX_W-1:0] response_link   [        $];
  integer             cycle_number;
  integer             grant_percent;
  integer             latency_limit;
  reg                 inject_error;

  // Scoreboard of index ownership
  integer             owner           [0:COUNT-1];
  integer             held            [        $];
  integer             chain           [        $];
  integer             free_total;
  integer             errors;
  integer             allocations;
  integer             returns;
  integer             recycles;
  integer             empty_seen;
  integer             alloc_percent;
  integer             return_percent;
  integer             single_percent;
  reg                 returns_enabled;
  integer             returned_after_fatal;
  reg                 fatal_seen;
  integer             abandoned_out;
  reg                 chain_accepted;

  task automatic fail(input string message);
    begin
      if (errors < 20) begin
        $error("cycle %0d: %s", cycle_number, message);
      end
      errors = errors + 1;
    end
  endtask

  task automatic clear_scoreboard;
    integer index;
    begin
      for (index = 0; index < COUNT; index = index + 1) begin
        owner[index] = FREE;
      end
      held.delete();
      chain.delete();
      response_due.delete();
      response_link.delete();
      free_total = COUNT;
      chain_accepted = 1'b1;
    end
  endtask

  // Build a chain from random held indexes, linking it in the owner RAM
  task automatic start_chain;
    integer length;
    integer pick;
    integer position;
    begin
      if (($urandom % 100) < single_percent) begin
        length = 1;
      end else begin
        length = 2 + $urandom % (MAX_CHAIN - 1);
      end
      if (length > held.size()) begin
        length = held.size();
      end
      chain.delete();
      for (position = 0; position < length; position = position + 1) begin
        pick = $urandom % held.size();
        chain.push_back(held[pick]);
        owner[held[pick]] = RETURNING;
        held.delete(pick);
      end
      for (position = 0; position + 1 < length; position = position + 1) begin
        link_ram[chain[position]] = chain[position+1];
      end
      s_head  = chain[0];
      s_tail  = chain[length-1];
      s_count = length;
      s_valid = 1'b1;
    end
  endtask

  // Sample every handshake at the clock edge
  always @(posedge clk) begin
    integer position;
    cycle_number = cycle_number + 1;

    if (!rst_n) begin
      clear_scoreboard();
      mem_rsp_valid <= 1'b0;
      fatal_seen = 1'b0;
      abandoned_out = 0;
    end else begin
      // Every index still on the list is lost with it
      if (fatal && !fatal_seen) begin
        fatal_seen = 1'b1;
        for (position = 0; position < COUNT; position = position + 1) begin
          if (owner[position] == FREE) owner[position] = ABANDONED;
        end
      end
      // Owner side
      if (mem_rsp_valid) begin
        mem_rsp_valid <= 1'b0;
      end
      if (mem_req_valid && mem_req_ready) begin
        if (mem_req_write) begin
          if (init_done && owner[mem_req_addr] != FREE) begin
            fail($sformatf("engine writes the link of held index %0d", mem_req_addr));
          end
          link_ram[mem_req_addr] = mem_req_link;
        end else begin
          if (owner[mem_req_addr] != FREE) begin
            fail($sformatf("engine reads the link of held index %0d", mem_req_addr));
          end
          response_due.push_back(cycle_number + $urandom % latency_limit);
          response_link.push_back(link_ram[mem_req_addr]);
        end
      end

      // Answer one cycle or more after the grant
      if (response_due.size() != 0 && response_due[0] == cycle_number) begin
        void'(response_due.pop_front());
        mem_rsp_valid <= 1'b1;
        mem_rsp_error <= inject_error;

        // Answer an error with a held index, which must never come out
        if (inject_error && held.size() != 0) begin
          mem_rsp_link <= held[0];
          void'(response_link.pop_front());
        end else begin
          mem_rsp_link <= response_link.pop_front();
        end
      end

      // User side
      if (m_valid && m_ready) begin
        if (owner[m_index] != FREE && !(fatal && owner[m_index] == ABANDONED)) begin
          fail($sformatf("index %0d handed out while not free", m_index));
        end
        if (owner[m_index] == ABANDONED) abandoned_out = abandoned_out + 1;
        owner[m_index] = HELD;
        held.push_back(m_index);
        free_total  = free_total - 1;
        allocations = allocations + 1;
      end
      if (s_valid && s_ready) begin
        for (position = 0; position < chain.size(); position = position + 1) begin
          owner[chain[position]] = FREE;
        end
        free_total = free_total + chain.size();
        returns = returns + 1;
        if (chain.size() == 1 && u_dut.recycle) begin
          recycles = recycles + 1;
        end
        chain.delete();
        chain_accepted = 1'b1;
      end
      if (init_done && u_dut.list_count_reg == 0 && !m_valid) begin
        empty_seen = empty_seen + 1;
      end
    end
  end

  // Drive new inputs and check the outputs just after each edge
  always @(posedge clk) begin
    #1;
    if (chain_accepted) begin
      s_valid = 1'b0;
      chain_accepted = 1'b0;
    end
    mem_req_ready = ($urandom % 100) < grant_percent;
    m_ready = ($urandom % 100) < alloc_percent;
    if (rst_n && init_done && !s_valid && returns_enabled && held.size() != 0 &&
        ($urandom % 100) < return_percent) begin
      start_chain();
    end
    if (rst_n && init_done && !fatal && free_count != free_total) begin
      fail($sformatf("free_count %0d, scoreboard holds %0d free", free_count, free_total));
    end
  end

  // Hold reset for a few cycles, then check that nothing is accepted at once
  task automatic apply_reset(input integer cycles);
    integer index;
    begin
      #2;
      rst_n = 1'b0;
      repeat (cycles) @(posedge clk);
      #2;
      rst_n   = 1'b1;
      s_valid = 1'b0;
      @(posedge clk);
      #2;
      if (s_ready || m_valid) begin
        fail("port ready in the first cycle after reset");
      end
      wait (init_done);
      #2;
      for (index = 0; index < COUNT; index = index + 1) begin
        if (link_ram[index] != ((index + 1) % (1 << IDX_W))) begin
          fail($sformatf("link %0d is %0d after initialization", index, link_ram[index]));
        end
      end
      if (free_count != COUNT) begin
        fail($sformatf("free_count %0d after initialization", free_count));
      end
    end
  endtask

  // Take every free index and check that exactly COUNT are held
  task automatic drain_all(input string label);
    integer idle;
    begin
      returns_enabled = 1'b0;
      wait (!s_valid);
      alloc_percent = 100;
      idle = 0;
      while (idle < 50) begin
        @(posedge clk);
        #2;
        idle = m_valid ? 0 : idle + 1;
      end
      if (held.size() != COUNT || free_count != 0) begin
        fail($sformatf(
             "%s: drained %0d of %0d indexes, free_count %0d", label, held.size(), COUNT, free_count
             ));
      end
      $display("mtm_freelist_tb: %s: all %0d indexes allocated once", label, held.size());
    end
  endtask

  // Return everything in chains and wait until the list has taken it
  task automatic return_all(input string label);
    begin
      alloc_percent   = 0;
      return_percent  = 100;
      single_percent  = 30;
      returns_enabled = 1'b1;
      wait (held.size() == 0 && !s_valid);
      repeat (40) @(posedge clk);
      #2;
      if (free_count != COUNT) begin
        fail($sformatf("%s: free_count %0d after returning everything", label, free_count));
      end
      $display("mtm_freelist_tb: %s: everything returned", label);
    end
  endtask

  // After a broken link only the prefetch and returned indexes can come out
  task automatic after_fatal(input string label);
    integer idle;
    integer start_held;
    begin
      returns_enabled = 1'b0;
      wait (!s_valid);
      alloc_percent = 100;
      start_held = held.size();
      idle = 0;
      while (idle < 50) begin
        @(posedge clk);
        #2;
        idle = m_valid ? 0 : idle + 1;
      end
      if (free_count != 0) begin
        fail($sformatf("%s: free_count %0d with nothing left to hand out", label, free_count));
      end
      if (abandoned_out > PREFETCH) begin
        fail($sformatf("%s: %0d indexes out of a broken list", label, abandoned_out));
      end
      if (returned_after_fatal != 0 && held.size() - start_held != returned_after_fatal) begin
        fail($sformatf("%s: %0d of %0d returned indexes came out again", label,
                       held.size() - start_held, returned_after_fatal));
      end
      if (!fatal) begin
        fail($sformatf("%s: fatal no longer set", label));
      end
      $display("mtm_freelist_tb: %s: %0d indexes out", label, held.size() - start_held);
    end
  endtask

  // Return every held index in chains and check that the new list counts them
  task automatic return_some(input string label);
    begin
      returned_after_fatal = held.size();
      alloc_percent   = 0;
      return_percent  = 100;
      single_percent  = 30;
      returns_enabled = 1'b1;
      wait (held.size() == 0 && !s_valid);
      repeat (40) @(posedge clk);
      #2;
      if (free_count != returned_after_fatal) begin
        fail($sformatf("%s: free_count %0d after returning %0d", label, free_count,
                       returned_after_fatal));
      end
      $display("mtm_freelist_tb: %s: %0d returned", label, returned_after_fatal);
    end
  endtask

  integer window;
  integer start_allocations;
  integer measure_cycles;

  // Stop a run that hangs
  initial begin
    repeat (CYCLES * 3 + 200 * COUNT) @(posedge clk);
    $fatal(1, "TEST FAILED: no end after %0d cycles", cycle_number);
  end

  initial begin
    rst_n = 1'b0;
    m_ready = 1'b0;
    s_valid = 1'b0;
    s_head = '0;
    s_tail = '0;
    s_count = '0;
    mem_req_ready = 1'b0;
    mem_rsp_valid = 1'b0;
    mem_rsp_link = '0;
    mem_rsp_error = 1'b0;
    inject_error = 1'b0;
    cycle_number = 0;
    grant_percent = 70;
    latency_limit = 2;
    alloc_percent = 50;
    return_percent = 30;
    single_percent = 40;
    returns_enabled = 1'b1;
    returned_after_fatal = 0;
    errors = 0;
    allocations = 0;
    returns = 0;
    recycles = 0;
    empty_seen = 0;
    clear_scoreboard();
    $display("mtm_freelist_tb: %0d indexes, prefetch %0d, return depth %0d", COUNT, PREFETCH,
             RETURN_DEPTH);

    apply_reset(3);
    $display("mtm_freelist_tb: initialization checked");

    // Random traffic in windows of changing mix, with one reset in the middle
    for (window = 0; window < CYCLES / 1000; window = window + 1) begin
      grant_percent   = 20 + $urandom % 81;
      latency_limit   = 1 + $urandom % MAX_LATENCY;
      alloc_percent   = $urandom % 101;
      return_percent  = $urandom % 101;
      single_percent  = (window % 3 == 0) ? 90 : 30;
      returns_enabled = (window % 5 != 2);
      if (window == CYCLES / 2000) begin
        repeat ($urandom % 500) @(posedge clk);
        $display("mtm_freelist_tb: reset in mid-traffic with %0d indexes held", held.size());
        apply_reset(1 + $urandom % 3);
      end
      repeat (1000) @(posedge clk);
      $display(
          "mtm_freelist_tb: window %0d, %0d allocations, %0d returns, %0d recycled, %0d errors",
          window, allocations, returns, recycles, errors);
    end

    // Empty the list, refill it from returns alone, and empty it again
    grant_percent = 60;
    drain_all("first drain");
    return_all("refill from empty");
    drain_all("second drain");
    return_all("second refill");

    // Measure the allocation rate with a fast owner
    grant_percent   = 100;
    latency_limit   = 1;
    returns_enabled = 1'b0;
    repeat (50) @(posedge clk);
    alloc_percent = 100;
    start_allocations = allocations;
    measure_cycles = (COUNT > 4 * PREFETCH) ? 2 * COUNT - 4 * PREFETCH : COUNT;
    repeat (measure_cycles) @(posedge clk);
    $display("mtm_freelist_tb: %0d allocations in %0d cycles", allocations - start_allocations,
             measure_cycles);
    if ((allocations - start_allocations) * 2 + 2 < measure_cycles) begin
      fail("allocation rate below one index per two cycles");
    end
    drain_all("rate drain");
    return_all("rate refill");

    // Answer a link read with an uncorrectable error, then run on returned indexes alone
    alloc_percent = 100;
    inject_error  = 1'b1;
    wait (fatal);
    inject_error = 1'b0;
    $display("mtm_freelist_tb: fatal raised, %0d indexes handed out", held.size());
    after_fatal("fatal drain");
    return_some("return after fatal");
    after_fatal("drain of the new list");
    apply_reset(2);
    drain_all("drain after fatal and reset");

    $display("mtm_freelist_tb: %0d allocations, %0d returns, %0d recycled, %0d empty-list cycles",
             allocations, returns, recycles, empty_seen);
    if (recycles == 0 || empty_seen == 0) begin
      fail("recycling or an empty list was never reached");
    end
    if (errors != 0) begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
