// Malaga-TM shaper bucket arithmetic

`include "mtm_defs.vh"

module mtm_shape_refill #(
    parameter TIME_W   = 16,
    parameter CHARGE_W = 15
) (
    input wire clk,

    input wire signed [`MTM_TOKEN_W-1:0] in_tokens,
    input wire        [      TIME_W-1:0] in_elapsed,
    input wire        [ `MTM_RATE_W-1:0] in_rate,
    input wire        [`MTM_DEPTH_W-1:0] in_depth,

    input wire [CHARGE_W-1:0] charge,
    input wire                floor_enable,

    output wire signed [`MTM_TOKEN_W-1:0] out_tokens
);

  localparam TOKEN_W = `MTM_TOKEN_W;
  localparam FRAC = `MTM_RATE_FRAC;
  localparam SUM_W = TOKEN_W + 1;
  localparam WHOLE_W = SUM_W - FRAC;
  localparam ROOM_W = `MTM_DEPTH_W + 1;
  localparam signed [WHOLE_W:0] FLOOR_BYTES = `MTM_CIR_FLOOR;
  localparam signed [ROOM_W-1:0] ROOM_FLOOR = -`MTM_CIR_FLOOR;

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

  // Stage C: add the bucket and the three parts and take off the charge. Reduce
  // the five terms to two with carry-save adders, so that one carry chain is
  // left, and apply the charge before the cap, as min(x, d) - c = min(x - c, d - c).
  wire [SUM_W-1:0] term0 = {b_tokens_reg[TOKEN_W-1], b_tokens_reg};
  wire [SUM_W-1:0] term1 = {{(SUM_W - PART_W) {1'b0}}, b_part0_reg};
  wire [SUM_W-1:0] term2 = {{(SUM_W - PART_W - 8) {1'b0}}, b_part1_reg, 8'd0};
  wire [SUM_W-1:0] term3 = {{(SUM_W - PART_W - 16) {1'b0}}, b_part2_reg, 16'd0};
  wire [SUM_W-1:0] term4 = ~{{(SUM_W - CHARGE_W - FRAC) {1'b0}}, charge, {FRAC{1'b0}}};
  wire [SUM_W-1:0] save0 = term0 ^ term1 ^ term2;
  wire [SUM_W-1:0] major0 = (term0 & term1) | (term0 & term2) | (term1 & term2);
  wire [SUM_W-1:0] carry0 = {major0[SUM_W-2:0], 1'b0};
  wire [SUM_W-1:0] save1 = save0 ^ carry0 ^ term3;
  wire [SUM_W-1:0] major1 = (save0 & carry0) | (save0 & term3) | (carry0 & term3);
  wire [SUM_W-1:0] carry1 = {major1[SUM_W-2:0], 1'b0};
  wire [SUM_W-1:0] save2 = save1 ^ carry1 ^ term4;
  wire [SUM_W-1:0] major2 = (save1 & carry1) | (save1 & term4) | (carry1 & term4);
  wire [SUM_W-1:0] carry2 = {major2[SUM_W-2:0], 1'b0};
  wire [SUM_W-1:0] net;

  mtm_shape_add #(
      .W(SUM_W)
  ) u_net (
      .a       (save2),
      .b       (carry2),
      .carry_in(1'b1),
      .sum     (net)
  );

  // Room left under the cap after the charge, in whole bytes
  wire signed [ROOM_W-1:0] room = $signed(
      {1'b0, b_depth_reg}
  ) - $signed(
      {{(ROOM_W - CHARGE_W) {1'b0}}, charge}
  );

  reg [SUM_W-1:0] c_net_reg;
  reg signed [ROOM_W-1:0] c_room_reg;
  reg c_room_low_reg;

  always @(posedge clk) begin
    c_net_reg      <= net;
    c_room_reg     <= room;
    c_room_low_reg <= room < ROOM_FLOOR;
  end

  // Stage D: cap, then hold a CIR bucket at its floor. A whole-byte compare is
  // enough, because the cap and the floor have no fraction bits.
  wire signed [WHOLE_W-1:0] net_whole = c_net_reg[SUM_W-1:FRAC];
  wire net_fraction = |c_net_reg[FRAC-1:0];
  wire [WHOLE_W:0] over_room;
  wire [WHOLE_W:0] over_floor;

  mtm_shape_add #(
      .W(WHOLE_W + 1)
  ) u_over_room (
      .a       ({net_whole[WHOLE_W-1], net_whole}),
      .b       (~{{(WHOLE_W + 1 - ROOM_W) {c_room_reg[ROOM_W-1]}}, c_room_reg}),
      .carry_in(1'b1),
      .sum     (over_room)
  );

  mtm_shape_add #(
      .W(WHOLE_W + 1)
  ) u_over_floor (
      .a       ({net_whole[WHOLE_W-1], net_whole}),
      .b       (FLOOR_BYTES[WHOLE_W:0]),
      .carry_in(1'b0),
      .sum     (over_floor)
  );

  wire above_room = !over_room[WHOLE_W] && (over_room != {(WHOLE_W + 1) {1'b0}} || net_fraction);
  wire below_floor = floor_enable && (above_room ? c_room_low_reg : over_floor[WHOLE_W]);
  wire [SUM_W-1:0] room_tokens = {
    {(SUM_W - ROOM_W - FRAC) {c_room_reg[ROOM_W-1]}}, c_room_reg, {FRAC{1'b0}}
  };
  wire [WHOLE_W:0] floor_whole = -FLOOR_BYTES;
  wire [SUM_W-1:0] floor_tokens = {floor_whole[WHOLE_W-1:0], {FRAC{1'b0}}};
  wire [SUM_W-1:0] result = below_floor ? floor_tokens : above_room ? room_tokens : c_net_reg;

  reg signed [TOKEN_W-1:0] d_tokens_reg;

  always @(posedge clk) begin
    d_tokens_reg <= result[TOKEN_W-1:0];
  end

  assign out_tokens = d_tokens_reg;

  wire unused_ok = &{1'b0, result[SUM_W-1], floor_whole[WHOLE_W], major0[SUM_W-1], major1[SUM_W-1],
      major2[SUM_W-1]};

endmodule
