// Malaga-TM shaper bucket arithmetic

`include "mtm_defs.vh"

module mtm_shape_refill #(
    parameter TIME_W   = 16,
    parameter CHARGE_W = 15
) (
    input wire clk,

    input wire signed [`MTM_TOKEN_W-1:0] in_tokens,
    input wire        [      TIME_W-1:0] in_time_now,
    input wire        [      TIME_W-1:0] in_commit_time,
    input wire        [      TIME_W-1:0] in_stamp,
    input wire                           in_crossing,
    input wire        [ `MTM_RATE_W-1:0] in_rate,
    input wire        [`MTM_DEPTH_W-1:0] in_depth,

    input wire [CHARGE_W-1:0] charge,
    input wire                floor_enable,

    output wire signed [`MTM_TOKEN_W-1:0] out_tokens,
    output wire                           stale
);

  localparam TOKEN_W = `MTM_TOKEN_W;
  localparam FRAC = `MTM_RATE_FRAC;
  localparam SUM_W = TOKEN_W + 1;
  localparam WHOLE_W = SUM_W - FRAC;
  localparam CSA_W = SUM_W + 1;
  localparam ROOM_W = `MTM_DEPTH_W + 1;
  localparam signed [WHOLE_W:0] FLOOR_BYTES = `MTM_CIR_FLOOR;
  localparam signed [ROOM_W-1:0] ROOM_FLOOR = -`MTM_CIR_FLOOR;

  // Stage A: capture the bucket and its parameters. The elapsed cycles up to
  // now and up to the commit are subtracted bytewise, the high byte for both
  // carries out of the low byte, and the carries and the crossing choose
  // only after the registers. The stamp arrives late from the RAM, and
  // synthesis would otherwise place the choices ahead of a full-width
  // subtraction.
  localparam HIGH_W = TIME_W - 8;

  wire [8:0] now_low = {1'b0, in_time_now[7:0]} + {1'b0, ~in_stamp[7:0]} + 9'd1;
  wire [8:0] commit_low = {1'b0, in_commit_time[7:0]} + {1'b0, ~in_stamp[7:0]} + 9'd1;
  wire [HIGH_W-1:0] now_high_borrow = in_time_now[TIME_W-1:8] + ~in_stamp[TIME_W-1:8];
  wire [HIGH_W-1:0] now_high = in_time_now[TIME_W-1:8] - in_stamp[TIME_W-1:8];
  wire [HIGH_W-1:0] commit_high_borrow = in_commit_time[TIME_W-1:8] + ~in_stamp[TIME_W-1:8];
  wire [HIGH_W-1:0] commit_high = in_commit_time[TIME_W-1:8] - in_stamp[TIME_W-1:8];

  reg signed [TOKEN_W-1:0] a_tokens_reg;
  reg [7:0] a_now_low_reg;
  reg a_now_carry_reg;
  reg [HIGH_W-1:0] a_now_high_reg;
  reg [HIGH_W-1:0] a_now_high_borrow_reg;
  reg [7:0] a_commit_low_reg;
  reg a_commit_carry_reg;
  reg [HIGH_W-1:0] a_commit_high_reg;
  reg [HIGH_W-1:0] a_commit_high_borrow_reg;
  reg a_crossing_reg;
  reg [`MTM_RATE_W-1:0] a_rate_reg;
  reg [`MTM_DEPTH_W-1:0] a_depth_reg;

  always @(posedge clk) begin
    a_tokens_reg             <= in_tokens;
    a_now_low_reg            <= now_low[7:0];
    a_now_carry_reg          <= now_low[8];
    a_now_high_reg           <= now_high;
    a_now_high_borrow_reg    <= now_high_borrow;
    a_commit_low_reg         <= commit_low[7:0];
    a_commit_carry_reg       <= commit_low[8];
    a_commit_high_reg        <= commit_high;
    a_commit_high_borrow_reg <= commit_high_borrow;
    a_crossing_reg           <= in_crossing;
    a_rate_reg               <= in_rate;
    a_depth_reg              <= in_depth;
  end

  wire [HIGH_W-1:0] a_now_high = a_now_carry_reg ? a_now_high_reg : a_now_high_borrow_reg;
  wire [HIGH_W-1:0] a_commit_high = a_commit_carry_reg ? a_commit_high_reg :
      a_commit_high_borrow_reg;
  wire [TIME_W-1:0] a_elapsed = a_crossing_reg ? {a_commit_high, a_commit_low_reg} :
      {a_now_high, a_now_low_reg};

  // Stage B: each byte of the elapsed cycles times each byte of the rate
  localparam LOW_PART_W = 16;
  localparam HIGH_PART_W = HIGH_W + 8;

  wire [7:0] elapsed_low = a_elapsed[7:0];
  wire [HIGH_W-1:0] elapsed_high = a_elapsed[TIME_W-1:8];

  reg signed [TOKEN_W-1:0] b_tokens_reg;
  reg [LOW_PART_W-1:0] b_low0_reg;
  reg [LOW_PART_W-1:0] b_low1_reg;
  reg [LOW_PART_W-1:0] b_low2_reg;
  reg [HIGH_PART_W-1:0] b_high0_reg;
  reg [HIGH_PART_W-1:0] b_high1_reg;
  reg [HIGH_PART_W-1:0] b_high2_reg;
  reg [`MTM_DEPTH_W-1:0] b_depth_reg;

  always @(posedge clk) begin
    b_tokens_reg <= a_tokens_reg;
    b_low0_reg   <= elapsed_low * a_rate_reg[7:0];
    b_low1_reg   <= elapsed_low * a_rate_reg[15:8];
    b_low2_reg   <= elapsed_low * a_rate_reg[23:16];
    b_high0_reg  <= elapsed_high * a_rate_reg[7:0];
    b_high1_reg  <= elapsed_high * a_rate_reg[15:8];
    b_high2_reg  <= elapsed_high * a_rate_reg[23:16];
    b_depth_reg  <= a_depth_reg;
  end

  // Stage C: reduce the bucket, the six products and the charge to two terms
  // with carry-save adders, apply the charge before the cap, as
  // min(x, d) - c = min(x - c, d - c), and add the fraction bits. Only the
  // carry out of the fraction goes on to stage D, so no carry chain runs the
  // full width in one cycle. The terms are extended by one bit, so that the
  // whole-byte vectors sum to the sign-extended whole bytes of the result.
  wire [CSA_W-1:0] term0 = {{(CSA_W - TOKEN_W) {b_tokens_reg[TOKEN_W-1]}}, b_tokens_reg};
  wire [CSA_W-1:0] term1 = {{(CSA_W - LOW_PART_W) {1'b0}}, b_low0_reg};
  wire [CSA_W-1:0] term2 = {{(CSA_W - HIGH_PART_W - 8) {1'b0}}, b_high0_reg, 8'd0};
  wire [CSA_W-1:0] term3 = {{(CSA_W - LOW_PART_W - 8) {1'b0}}, b_low1_reg, 8'd0};
  wire [CSA_W-1:0] term4 = {{(CSA_W - HIGH_PART_W - 16) {1'b0}}, b_high1_reg, 16'd0};
  wire [CSA_W-1:0] term5 = {{(CSA_W - LOW_PART_W - 16) {1'b0}}, b_low2_reg, 16'd0};
  wire [CSA_W-1:0] term6 = {{(CSA_W - HIGH_PART_W - 24) {1'b0}}, b_high2_reg, 24'd0};
  wire [CSA_W-1:0] term7 = ~{{(CSA_W - CHARGE_W - FRAC) {1'b0}}, charge, {FRAC{1'b0}}};

  // Reduce eight terms to two in four levels
  wire [CSA_W-1:0] save0 = term0 ^ term1 ^ term2;
  wire [CSA_W-1:0] major0 = (term0 & term1) | (term0 & term2) | (term1 & term2);
  wire [CSA_W-1:0] carry0 = {major0[CSA_W-2:0], 1'b0};
  wire [CSA_W-1:0] save1 = term3 ^ term4 ^ term5;
  wire [CSA_W-1:0] major1 = (term3 & term4) | (term3 & term5) | (term4 & term5);
  wire [CSA_W-1:0] carry1 = {major1[CSA_W-2:0], 1'b0};

  wire [CSA_W-1:0] save2 = save0 ^ carry0 ^ save1;
  wire [CSA_W-1:0] major2 = (save0 & carry0) | (save0 & save1) | (carry0 & save1);
  wire [CSA_W-1:0] carry2 = {major2[CSA_W-2:0], 1'b0};
  wire [CSA_W-1:0] save3 = carry1 ^ term6 ^ term7;
  wire [CSA_W-1:0] major3 = (carry1 & term6) | (carry1 & term7) | (term6 & term7);
  wire [CSA_W-1:0] carry3 = {major3[CSA_W-2:0], 1'b0};

  wire [CSA_W-1:0] save4 = save2 ^ carry2 ^ save3;
  wire [CSA_W-1:0] major4 = (save2 & carry2) | (save2 & save3) | (carry2 & save3);
  wire [CSA_W-1:0] carry4 = {major4[CSA_W-2:0], 1'b0};

  wire [CSA_W-1:0] save5 = save4 ^ carry4 ^ carry3;
  wire [CSA_W-1:0] major5 = (save4 & carry4) | (save4 & carry3) | (carry4 & carry3);
  wire [CSA_W-1:0] carry5 = {major5[CSA_W-2:0], 1'b0};

  // Add the fraction, with the one that completes the charge's negation
  wire [FRAC:0] fraction = {1'b0, save5[FRAC-1:0]} + {1'b0, carry5[FRAC-1:0]} + {{FRAC{1'b0}}, 1'b1};

  // Room left under the cap after the charge, in whole bytes
  wire signed [ROOM_W-1:0] room = $signed(
      {1'b0, b_depth_reg}
  ) - $signed(
      {{(ROOM_W - CHARGE_W) {1'b0}}, charge}
  );

  reg [WHOLE_W:0] c_save_reg;
  reg [WHOLE_W:0] c_carry_reg;
  reg [FRAC-1:0] c_fraction_reg;
  reg c_fraction_carry_reg;
  reg signed [ROOM_W-1:0] c_room_reg;
  reg c_room_low_reg;

  always @(posedge clk) begin
    c_save_reg           <= save5[CSA_W-1:FRAC];
    c_carry_reg          <= carry5[CSA_W-1:FRAC];
    c_fraction_reg       <= fraction[FRAC-1:0];
    c_fraction_carry_reg <= fraction[FRAC];
    c_room_reg           <= room;
    c_room_low_reg       <= room < ROOM_FLOOR;
  end

  // Stage D: add the whole bytes, and compare them with the room and the floor
  // in parallel, each through one more carry-save adder. The carry out of the
  // fraction takes the free low bit of each carry vector. A whole-byte compare
  // is enough, because the cap and the floor have no fraction bits.
  wire net_fraction = |c_fraction_reg;
  wire [WHOLE_W:0] save_wide = c_save_reg;
  wire [WHOLE_W:0] carry_wide = c_carry_reg;
  wire [WHOLE_W:0] room_wide = ~{{(WHOLE_W + 1 - ROOM_W) {c_room_reg[ROOM_W-1]}}, c_room_reg};
  wire [WHOLE_W:0] floor_wide = FLOOR_BYTES[WHOLE_W:0];
  wire [WHOLE_W:0] room_save = save_wide ^ carry_wide ^ room_wide;
  wire [WHOLE_W:0] room_major = (save_wide & carry_wide) | (save_wide & room_wide) |
      (carry_wide & room_wide);
  wire [WHOLE_W:0] floor_save = save_wide ^ carry_wide ^ floor_wide;
  wire [WHOLE_W:0] floor_major = (save_wide & carry_wide) | (save_wide & floor_wide) |
      (carry_wide & floor_wide);
  wire [WHOLE_W-1:0] net_whole;
  wire [WHOLE_W:0] over_room;
  wire [WHOLE_W:0] over_floor;

  mtm_shape_add #(
      .W(WHOLE_W)
  ) u_net (
      .a       (c_save_reg[WHOLE_W-1:0]),
      .b       (c_carry_reg[WHOLE_W-1:0]),
      .carry_in(c_fraction_carry_reg),
      .sum     (net_whole)
  );

  mtm_shape_add #(
      .W(WHOLE_W + 1)
  ) u_over_room (
      .a       (room_save),
      .b       ({room_major[WHOLE_W-1:0], c_fraction_carry_reg}),
      .carry_in(1'b1),
      .sum     (over_room)
  );

  mtm_shape_add #(
      .W(WHOLE_W + 1)
  ) u_over_floor (
      .a       (floor_save),
      .b       ({floor_major[WHOLE_W-1:0], c_fraction_carry_reg}),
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
  wire [SUM_W-1:0] net_tokens = {net_whole, c_fraction_reg};
  wire [SUM_W-1:0] result = below_floor ? floor_tokens : above_room ? room_tokens : net_tokens;

  reg signed [TOKEN_W-1:0] d_tokens_reg;

  always @(posedge clk) begin
    d_tokens_reg <= result[TOKEN_W-1:0];
  end

  assign out_tokens = d_tokens_reg;

  // Flag a bucket not written for half the time range, a stage after the read
  assign stale = a_elapsed[TIME_W-1];

  wire unused_ok = &{1'b0, result[SUM_W-1], floor_whole[WHOLE_W], major0[CSA_W-1], major1[CSA_W-1],
      major2[CSA_W-1], major3[CSA_W-1], major4[CSA_W-1], major5[CSA_W-1], room_major[WHOLE_W],
      floor_major[WHOLE_W]};

endmodule
