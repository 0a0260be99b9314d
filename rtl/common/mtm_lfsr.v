// Galois LFSR

// The default taps give x^16 + x^14 + x^13 + x^11 + 1, a maximal-length polynomial.
// Each step shifts right and, when the bit shifted out is 1, XORs TAPS into the state.
// Another WIDTH needs its own TAPS.
module mtm_lfsr #(
    parameter integer             WIDTH = 16,
    parameter         [WIDTH-1:0] TAPS  = 16'hB400
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             load,
    input  wire [WIDTH-1:0] seed,
    input  wire             advance,
    output wire [WIDTH-1:0] state
);

  // A zero seed would lock the register at zero, so it loads this value instead
  localparam [WIDTH-1:0] NONZERO_SEED = {{(WIDTH - 1) {1'b0}}, 1'b1};

  reg  [WIDTH-1:0] state_reg;

  wire [WIDTH-1:0] state_next = (state_reg >> 1) ^ (state_reg[0] ? TAPS : {WIDTH{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= NONZERO_SEED;
    end else if (load) begin
      state_reg <= (seed == {WIDTH{1'b0}}) ? NONZERO_SEED : seed;
    end else if (advance) begin
      state_reg <= state_next;
    end
  end

  assign state = state_reg;

endmodule
