// Checker reset window

  // Include inside the body of each checker, which must have clk and rst_n.
  reg reset_sampled;
  reg reset_held;

  // Note the edges that sample rst_n low
  always @(posedge clk) begin
    reset_sampled <= !rst_n;
  end

  // Update the window on the falling edge. Simulators differ in whether disable iff reads
  // sampled or current values, and a value that changes between rising edges reads the
  // same in both.
  always @(negedge clk) begin
    reset_held <= !rst_n || reset_sampled;
  end

  // Hold checks off while rst_n is low and at the next edge, where $past still returns
  // values from before the reset
  wire reset_window = !rst_n || reset_held;
