// FIFO test

module mtm_fifo_tb #(
    parameter integer RAM = 0
);

  localparam integer WIDTH = 16;
  localparam integer DEPTH = 5;
  localparam integer COUNT_W = 3;
  localparam integer CYCLES = 20000;

  reg clk = 1'b0;
  always #5 clk = ~clk;

  reg                rst_n;
  reg                s_valid;
  wire               s_ready;
  reg  [  WIDTH-1:0] s_data;
  wire               m_valid;
  reg                m_ready;
  wire [  WIDTH-1:0] m_data;
  wire [COUNT_W-1:0] count;

  // Pick the flop FIFO or the FIFO in RAM
  generate
    if (RAM == 0) begin : g_flops
      mtm_fifo #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) u_dut (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(s_valid),
          .s_ready(s_ready),
          .s_data (s_data),
          .m_valid(m_valid),
          .m_ready(m_ready),
          .m_data (m_data),
          .count  (count)
      );
    end else begin : g_ram
      mtm_fifo_ram #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) u_dut (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(s_valid),
          .s_ready(s_ready),
          .s_data (s_data),
          .m_valid(m_valid),
          .m_ready(m_ready),
          .m_data (m_data),
          .count  (count)
      );
    end
  endgenerate

  // Reference queue
  reg [WIDTH-1:0] model[$];
  integer errors = 0;
  integer pushes = 0;
  integer pops = 0;
  integer full_cycles = 0;
  integer full_pops = 0;
  integer cycle;
  integer streak;
  integer best_streak;
  integer valid_percent;
  integer ready_percent;

  task automatic check_and_step;
    reg push;
    reg pop;
    begin
      push = s_valid && s_ready;
      pop  = m_valid && m_ready;

      // Compare outputs before the edge
      if (rst_n) begin
        // The FIFO in RAM shows its head up to three cycles after the push
        if (RAM == 0 ? (m_valid !== (model.size() != 0)) : (m_valid && model.size() == 0)) begin
          $error("m_valid %b with %0d entries in the model", m_valid, model.size());
          errors = errors + 1;
        end
        if (count !== model.size()) begin
          $error("count %0d, model holds %0d", count, model.size());
          errors = errors + 1;
        end
        if (s_ready !== (model.size() < DEPTH)) begin
          $error("s_ready %b with %0d entries", s_ready, model.size());
          errors = errors + 1;
        end
        if (m_valid && model.size() != 0 && m_data !== model[0]) begin
          $error("m_data %h, expected %h", m_data, model[0]);
          errors = errors + 1;
        end
      end

      @(posedge clk);
      if (!rst_n) begin
        model.delete();
      end else begin
        if (pop) begin
          void'(model.pop_front());
          pops = pops + 1;
        end
        if (push) begin
          model.push_back(s_data);
          pushes = pushes + 1;
        end
        streak = (push && pop) ? streak + 1 : 0;
        if (streak > best_streak) best_streak = streak;
      end
      #1;
    end
  endtask

  initial begin
    rst_n = 1'b0;
    s_valid = 1'b0;
    s_data = '0;
    m_ready = 1'b0;
    streak = 0;
    best_streak = 0;
    valid_percent = 50;
    ready_percent = 50;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    $display("mtm_fifo_tb: %0d cycles of random traffic, depth %0d", CYCLES, DEPTH);

    for (cycle = 0; cycle < CYCLES; cycle = cycle + 1) begin
      // Change the traffic mix every 1000 cycles
      if (cycle % 1000 == 0) begin
        valid_percent = 10 + $urandom % 91;
        ready_percent = 10 + $urandom % 91;
        if (cycle % 4000 == 2000) begin
          valid_percent = 100;
          ready_percent = 100;
        end
      end

      // Reset in mid-traffic now and then
      rst_n   = !(cycle % 3333 == 3000);
      s_valid = ($urandom % 100) < valid_percent;
      s_data  = $urandom;
      m_ready = ($urandom % 100) < ready_percent;
      if (valid_percent == 100 && ready_percent == 100 && rst_n) begin
        full_cycles = full_cycles + 1;
        full_pops = full_pops + (m_valid && m_ready);
      end
      check_and_step();
      if (cycle % 5000 == 4999) begin
        $display("mtm_fifo_tb: cycle %0d, %0d pushes, %0d pops, %0d errors", cycle + 1, pushes,
                 pops, errors);
      end
    end

    // Expect a pop every cycle from the flop FIFO and every other cycle from the RAM
    if (RAM == 0 && best_streak < 500) begin
      $error("longest run of push and pop in one cycle was %0d", best_streak);
      errors = errors + 1;
    end
    if (RAM != 0 && full_pops * 100 < full_cycles * 45) begin
      $error("%0d pops in %0d cycles of full traffic", full_pops, full_cycles);
      errors = errors + 1;
    end
    $display("mtm_fifo_tb: %0d pops in %0d cycles of full traffic", full_pops, full_cycles);
    $display("mtm_fifo_tb: longest back-to-back run %0d cycles", best_streak);
    if (errors != 0) begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
