// Round-robin arbiter test

module mtm_rr_arb_tb #(
    parameter integer N      = 5,
    parameter integer CYCLES = 20000
);

  reg clk = 1'b0;
  always #5 clk = ~clk;

  reg          rst_n;
  reg  [N-1:0] req;
  wire [N-1:0] grant;
  reg          advance;

  mtm_rr_arb #(
      .N(N)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req),
      .grant  (grant),
      .advance(advance)
  );

  // Reference: the requester after the last one advanced past goes first
  integer next_turn;
  integer expect_index;
  integer errors = 0;
  integer cycle;
  integer offset;
  integer grants[0:N-1];
  integer request_percent;
  integer index;

  function automatic integer expected_winner(input [N-1:0] request, input integer start);
    integer step;
    begin
      expected_winner = -1;
      for (step = 0; step < N; step = step + 1) begin
        if (expected_winner < 0 && request[(start+step)%N]) begin
          expected_winner = (start + step) % N;
        end
      end
    end
  endfunction

  initial begin
    rst_n = 1'b0;
    req = '0;
    advance = 1'b0;
    next_turn = 0;
    request_percent = 50;
    for (index = 0; index < N; index = index + 1) grants[index] = 0;
    repeat (2) @(posedge clk);
    #1;
    rst_n = 1'b1;
    $display("mtm_rr_arb_tb: %0d requesters, %0d cycles", N, CYCLES);

    for (cycle = 0; cycle < CYCLES; cycle = cycle + 1) begin
      if (cycle % 1000 == 0) begin
        request_percent = (cycle % 4000 == 0) ? 100 : 10 + $urandom % 91;
      end

      // Reset now and then
      if (cycle % 7000 == 6999) begin
        rst_n = 1'b0;
        @(posedge clk);
        #1;
        rst_n = 1'b1;
        next_turn = 0;
      end

      for (index = 0; index < N; index = index + 1) begin
        req[index] = ($urandom % 100) < request_percent;
      end
      advance = ($urandom % 4) != 0;
      #1;

      // Compare with the reference
      expect_index = expected_winner(req, next_turn);
      if (expect_index < 0 ? grant != '0 : grant != (1 << expect_index)) begin
        if (errors < 10) begin
          $error("req %b turn %0d: grant %b, expected requester %0d", req, next_turn, grant,
                 expect_index);
        end
        errors = errors + 1;
      end

      @(posedge clk);
      if (advance && expect_index >= 0) begin
        next_turn = (expect_index + 1) % N;
        grants[expect_index] = grants[expect_index] + 1;
      end
      #1;
    end

    // With every requester active, each gets an equal share
    req = '1;
    advance = 1'b1;
    for (index = 0; index < N; index = index + 1) grants[index] = 0;
    for (cycle = 0; cycle < 10 * N; cycle = cycle + 1) begin
      #1;
      for (index = 0; index < N; index = index + 1) begin
        if (grant[index]) grants[index] = grants[index] + 1;
      end
      @(posedge clk);
    end
    for (index = 0; index < N; index = index + 1) begin
      if (grants[index] != 10) begin
        $error("requester %0d got %0d of %0d grants", index, grants[index], 10 * N);
        errors = errors + 1;
      end
    end
    $display("mtm_rr_arb_tb: equal shares checked, %0d errors", errors);

    if (errors != 0) begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
