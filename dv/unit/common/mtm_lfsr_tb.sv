// Galois LFSR test

module mtm_lfsr_tb;

  localparam integer WIDTH = 16;
  localparam integer PERIOD = (1 << WIDTH) - 1;

  reg clk = 1'b0;
  always #5 clk = ~clk;

  reg              rst_n;
  reg              load;
  reg  [WIDTH-1:0] seed;
  reg              advance;
  wire [WIDTH-1:0] state;

  mtm_lfsr #(
      .WIDTH(WIDTH)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .load   (load),
      .seed   (seed),
      .advance(advance),
      .state  (state)
  );

  // Reference step built from the exponents of x^16 + x^14 + x^13 + x^11 + 1
  function automatic [WIDTH-1:0] reference_step(input [WIDTH-1:0] value);
    reg [WIDTH-1:0] taps;
    begin
      taps = '0;
      taps[16-1] = 1'b1;
      taps[14-1] = 1'b1;
      taps[13-1] = 1'b1;
      taps[11-1] = 1'b1;
      reference_step = (value >> 1) ^ (value[0] ? taps : '0);
    end
  endfunction

  reg     [WIDTH-1:0] expected;
  reg     [WIDTH-1:0] first;
  reg                 seen       [0:PERIOD];
  integer             errors = 0;
  integer             step;
  integer             index;

  task automatic check(input string label);
    begin
      #1;
      if (state !== expected) begin
        if (errors < 10) $error("%s: state %h, expected %h", label, state, expected);
        errors = errors + 1;
      end
    end
  endtask

  initial begin
    rst_n = 1'b0;
    load = 1'b0;
    seed = '0;
    advance = 1'b0;
    for (index = 0; index <= PERIOD; index = index + 1) seen[index] = 1'b0;
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    $display("mtm_lfsr_tb: full period of x^16 + x^14 + x^13 + x^11 + 1");

    // Walk the whole period from the reset state
    expected = state;
    first = state;
    if (state == '0) begin
      $error("reset state is zero");
      errors = errors + 1;
    end
    seen[state] = 1'b1;
    step = 0;
    while (step < PERIOD) begin
      advance = ($urandom % 8) != 0;
      @(posedge clk);
      if (advance) begin
        expected = reference_step(expected);
        step = step + 1;
      end
      check("walk");
      if (advance && step < PERIOD) begin
        if (seen[state] || state == '0) begin
          if (errors < 10) $error("state %h after %0d steps was seen before", state, step);
          errors = errors + 1;
        end
        seen[state] = 1'b1;
      end
    end
    if (state !== first) begin
      $error("period is not %0d", PERIOD);
      errors = errors + 1;
    end
    $display("mtm_lfsr_tb: period checked, %0d errors", errors);

    // Load seeds, including zero, with and without advance
    for (step = 0; step < 200; step = step + 1) begin
      load = ($urandom % 3) == 0;
      advance = ($urandom % 2) == 0;
      seed = (step % 10 == 0) ? '0 : $urandom;
      @(posedge clk);
      if (load) expected = (seed == '0) ? state : seed;
      else if (advance) expected = reference_step(expected);
      #1;
      if (load && seed == '0) begin
        if (state == '0) begin
          $error("a zero seed loaded zero");
          errors = errors + 1;
        end
        expected = state;
      end
      check("load");
    end

    if (errors != 0) begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
