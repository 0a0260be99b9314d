// Malaga-TM shaper carry-select adder

module mtm_shape_add #(
    parameter W = 46
) (
    input  wire [W-1:0] a,
    input  wire [W-1:0] b,
    input  wire         carry_in,
    output wire [W-1:0] sum
);

  localparam LOW_W = W / 2;
  localparam HIGH_W = W - LOW_W;

  // Add the low half, and the high half for both carries, in parallel. The
  // synthesis builds ripple adders, which are too slow for the full width.
  wire [ LOW_W:0] low = {1'b0, a[LOW_W-1:0]} + {1'b0, b[LOW_W-1:0]} + {{LOW_W{1'b0}}, carry_in};
  wire [HIGH_W:0] high0 = {1'b0, a[W-1:LOW_W]} + {1'b0, b[W-1:LOW_W]};
  wire [HIGH_W:0] high1 = {1'b0, a[W-1:LOW_W]} + {1'b0, b[W-1:LOW_W]} + {{HIGH_W{1'b0}}, 1'b1};
  wire [HIGH_W:0] high = low[LOW_W] ? high1 : high0;

  assign sum = {high[HIGH_W-1:0], low[LOW_W-1:0]};

  wire unused_ok = &{1'b0, high[HIGH_W]};

endmodule
