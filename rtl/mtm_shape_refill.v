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
  localparam PRODUCT_W = TIME_W + `MTM_RATE_W;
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

  // Stage B: elapsed cycles times rate
  reg signed [TOKEN_W-1:0] b_tokens_reg;
  reg [PRODUCT_W-1:0] b_refill_reg;
  reg [`MTM_DEPTH_W-1:0] b_depth_reg;

  always @(posedge clk) begin
    b_tokens_reg <= a_tokens_reg;
    b_refill_reg <= a_elapsed_reg * a_rate_reg;
    b_depth_reg  <= a_depth_reg;
  end

  // Stage C: add, cap at the depth, then charge
  wire signed [SUM_W-1:0] sum = {b_tokens_reg[TOKEN_W-1], b_tokens_reg} +
      $signed({{(SUM_W - PRODUCT_W) {1'b0}}, b_refill_reg});
  wire signed [SUM_W-1:0] cap = $signed({{(SUM_W - `MTM_DEPTH_W - FRAC) {1'b0}}, b_depth_reg, {FRAC{1'b0}}});
  wire signed [SUM_W-1:0] capped = (sum > cap) ? cap : sum;
  wire signed [SUM_W-1:0] charged = capped -
      $signed({{(SUM_W - CHARGE_W - FRAC) {1'b0}}, charge, {FRAC{1'b0}}});
  wire signed [SUM_W-1:0] floored = (floor_enable && charged < FLOOR) ? FLOOR : charged;

  reg signed [TOKEN_W-1:0] c_tokens_reg;

  always @(posedge clk) begin
    c_tokens_reg <= floored[TOKEN_W-1:0];
  end

  assign out_tokens = c_tokens_reg;

  wire unused_ok = &{1'b0, floored[SUM_W-1]};

endmodule
