// Parallel-prefix adder

module mtm_prefix_add #(
    parameter integer WIDTH = 32
) (
    input  wire [WIDTH-1:0] left,
    input  wire [WIDTH-1:0] right,
    output wire [WIDTH-1:0] sum
);

  localparam integer LEVELS = (WIDTH > 1) ? $clog2(WIDTH) : 1;

  // Combine generate and propagate pairs over doubling spans (Kogge-Stone), so the
  // carry into every bit is known after log2 of the width levels
  wire [WIDTH-1:0] generate_bit = left & right;
  wire [WIDTH-1:0] propagate_bit = left ^ right;
  wire [WIDTH-1:0] group_generate[0:LEVELS];
  wire [WIDTH-1:0] group_propagate[0:LEVELS];

  assign group_generate[0]  = generate_bit;
  assign group_propagate[0] = propagate_bit;

  genvar level;
  genvar position;
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      localparam integer SPAN = 1 << level;
      for (position = 0; position < WIDTH; position = position + 1) begin : g_position
        if (position >= SPAN) begin : g_combine
          assign group_generate[level+1][position] = group_generate[level][position] |
              (group_propagate[level][position] & group_generate[level][position-SPAN]);
          assign group_propagate[level+1][position] = group_propagate[level][position] &
              group_propagate[level][position-SPAN];
        end else begin : g_pass
          assign group_generate[level+1][position]  = group_generate[level][position];
          assign group_propagate[level+1][position] = group_propagate[level][position];
        end
      end
    end
  endgenerate

  wire [WIDTH-1:0] carry_in = {group_generate[LEVELS][WIDTH-2:0], 1'b0};
  assign sum = propagate_bit ^ carry_in;

endmodule
