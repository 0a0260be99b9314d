// Malaga-TM shaper bucket arithmetic

`include "mtm_defs.vh"

module mtm_shape_refill #(
    parameter TIME_W   = 16,
    parameter CHARGE_W = 15
) (
    input wire clk,

    input wire signed [`MTM_TOKEN_W-1:0] in_tokens,
    input wire        [      TIME_W-1:0] in_elapsed,
    input wire        [  `MTM_RATE_W-1:0] in_rate,
    input wire        [ `MTM_DEPTH_W-1:0] in_depth,

    input wire [CHARGE_W-1:0] charge,
    input wire                floor_enable,

    output wire signed [`MTM_TOKEN_W-1:0] out_tokens
);

  localparam TOKEN_W = `MTM_TOKEN_W;
  localparam FRAC = `MTM_RATE_FRAC;
  localparam SUM_W = TOKEN_W + 1;
  localparam signed [SUM_W-1:0] FLOOR = -($signed({{(SUM_W - 14) {1'b0}}, 14'd`MTM_CIR_FLOOR}) <<< FRAC);

  // Stage A: capture the bucket and its parameters
  reg signed [TOKEN_W-1:0] a_tokens_reg;
  reg [TIME_W-1:0] a_elapsed_reg;
  reg [`MTM_RATE_W-1:0] a_rate_reg;
  reg [`MTM_DEPTH_W-1:0] a_depth_reg;

  always @(posedge clk) begin
    a_tokens_reg  <= in_tokens;
    a_elapsed_reg <= in_elapsed;
    a_rate_reg    <= in_rate;
    a_depth_reg   <= in_depth;
  end

  // Stage B: elapsed cycles times each byte of the rate
  localparam PART_W = TIME_W + 8;

  reg signed [TOKEN_W-1:0] b_tokens_reg;
  reg [PART_W-1:0] b_part0_reg;
  reg [PART_W-1:0] b_part1_reg;
  reg [PART_W-1:0] b_part2_reg;
  reg [`MTM_DEPTH_W-1:0] b_depth_reg;

  always @(posedge clk) begin
    b_tokens_reg <= a_tokens_reg;
    b_part0_reg  <= a_elapsed_reg * a_rate_reg[7:0];
    b_part1_reg  <= a_elapsed_reg * a_rate_reg[15:8];
    b_part2_reg  <= a_elapsed_reg * a_rate_reg[23:16];
    b_depth_reg  <= a_depth_reg;
  end

  // Stage C: add the bucket and the three parts. Reduce the four terms to two
  // with carry-save adders first, so that only one carry chain is left.
  wire [SUM_W-1:0] term0 = {b_tokens_reg[TOKEN_W-1], b_tokens_reg};
  wire [SUM_W-1:0] term1 = {{(SUM_W - PART_W) {1'b0}}, b_part0_reg};
  wire [SUM_W-1:0] term2 = {{(SUM_W - PART_W - 8) {1'b0}}, b_part1_reg, 8'd0};
  wire [SUM_W-1:0] term3 = {{(SUM_W - PART_W - 16) {1'b0}}, b_part2_reg, 16'd0};
  wire [SUM_W-1:0] save0 = term0 ^ term1 ^ term2;
  wire [SUM_W-1:0] carry0 = {(term0[SUM_W-2:0] & term1[SUM_W-2:0]) |
                             (term0[SUM_W-2:0] & term2[SUM_W-2:0]) |
                             (term1[SUM_W-2:0] & term2[SUM_W-2:0]), 1'b0};
  wire [SUM_W-1:0] save1 = save0 ^ carry0 ^ term3;
  wire [SUM_W-1:0] carry1 = {(save0[SUM_W-2:0] & carry0[SUM_W-2:0]) |
                             (save0[SUM_W-2:0] & term3[SUM_W-2:0]) |
                             (carry0[SUM_W-2:0] & term3[SUM_W-2:0]), 1'b0};

  reg signed [SUM_W-1:0] c_sum_reg;
  reg [`MTM_DEPTH_W-1:0] c_depth_reg;

  always @(posedge clk) begin
    c_sum_reg   <= save1 + carry1;
    c_depth_reg <= b_depth_reg;
  end

  // Stage D: cap at the depth, then charge
  wire signed [SUM_W-1:0] cap = $signed({{(SUM_W - `MTM_DEPTH_W - FRAC) {1'b0}}, c_depth_reg, {FRAC{1'b0}}});
  wire signed [SUM_W-1:0] capped = (c_sum_reg > cap) ? cap : c_sum_reg;
  wire signed [SUM_W-1:0] charged = capped -
      $signed({{(SUM_W - CHARGE_W - FRAC) {1'b0}}, charge, {FRAC{1'b0}}});
  wire signed [SUM_W-1:0] floored = (floor_enable && charged < FLOOR) ? FLOOR : charged;

  reg signed [TOKEN_W-1:0] d_tokens_reg;

  always @(posedge clk) begin
    d_tokens_reg <= floored[TOKEN_W-1:0];
  end

  assign out_tokens = d_tokens_reg;

  wire unused_ok = &{1'b0, floored[SUM_W-1]};

endmodule
