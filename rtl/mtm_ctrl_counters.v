// Malaga-TM global counters

`include "mtm_defs.vh"

module mtm_ctrl_counters (
    input wire clk,
    input wire rst_n,

    input wire                     meta_error,
    input wire                     enq_count_valid,
    input wire                     sent_valid,
    input wire [   `MTM_LEN_W-1:0] sent_length,
    input wire [              3:0] drop_valid_vec,
    input wire [4*`MTM_DROP_W-1:0] drop_reason_vec,

    input wire latch_sent_pkts,
    input wire latch_sent_bytes,
    input wire latch_enq_pkts,

    output wire [31:0] sent_pkts_lo,
    output wire [31:0] sent_pkts_hi,
    output wire [31:0] sent_bytes_lo,
    output wire [31:0] sent_bytes_hi,
    output wire [31:0] enq_pkts_lo,
    output wire [31:0] enq_pkts_hi,
    output wire [31:0] meta_errors,
    output wire [7*32-1:0] drop_counts
);

  localparam LEN_W = `MTM_LEN_W;
  localparam DROP_W = `MTM_DROP_W;
  localparam DROP_SOURCES = 4;
  localparam DROP_REASONS = 7;
  localparam STEP_W = LEN_W;
  localparam INCREMENT_W = 3;

  localparam PIECE_W = 16;
  localparam [PIECE_W-1:0] PIECE_ONES = {PIECE_W{1'b1}};
  localparam [PIECE_W-1:0] PIECE_ONE = 1;

  localparam WIDE_W = 64;
  localparam WIDE_PIECES = WIDE_W / PIECE_W;
  localparam WIDE_COUNTERS = 3;
  localparam SENT_PKTS = 0;
  localparam SENT_BYTES = 1;
  localparam ENQ_PKTS = 2;

  localparam NARROW_W = 32;
  localparam NARROW_COUNTERS = DROP_REASONS + 1;
  localparam META_ERRORS = DROP_REASONS;

  localparam [WIDE_W-PIECE_W-1:0] WIDE_PLUS_RESET = {(WIDE_PIECES - 1) {PIECE_ONE}};

  integer counter;
  integer piece;
  integer source;

  // Register the events
  reg meta_error_reg;
  reg enq_count_reg;
  reg sent_valid_reg;
  reg [LEN_W-1:0] sent_length_reg;
  reg [DROP_SOURCES-1:0] drop_valid_reg;
  reg [DROP_SOURCES*DROP_W-1:0] drop_reason_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      meta_error_reg <= 1'b0;
      enq_count_reg  <= 1'b0;
      sent_valid_reg <= 1'b0;
      drop_valid_reg <= {DROP_SOURCES{1'b0}};
    end else begin
      meta_error_reg <= meta_error;
      enq_count_reg  <= enq_count_valid;
      sent_valid_reg <= sent_valid;
      drop_valid_reg <= drop_valid_vec;
    end
  end

  always @(posedge clk) begin
    sent_length_reg <= sent_length;
    drop_reason_reg <= drop_reason_vec;
  end

  // Count the sources of each drop reason, a cycle ahead of the add
  reg [INCREMENT_W-1:0] drop_increment[0:DROP_REASONS-1];
  reg [INCREMENT_W-1:0] drop_increment_reg[0:DROP_REASONS-1];

  always @(*) begin
    for (counter = 0; counter < DROP_REASONS; counter = counter + 1) begin
      drop_increment[counter] = {INCREMENT_W{1'b0}};
      for (source = 0; source < DROP_SOURCES; source = source + 1) begin
        if (drop_valid_reg[source] &&
            (drop_reason_reg[source*DROP_W+:DROP_W] == counter[DROP_W-1:0])) begin
          drop_increment[counter] = drop_increment[counter] + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (counter = 0; counter < DROP_REASONS; counter = counter + 1) begin
        drop_increment_reg[counter] <= {INCREMENT_W{1'b0}};
      end
    end else begin
      for (counter = 0; counter < DROP_REASONS; counter = counter + 1) begin
        drop_increment_reg[counter] <= drop_increment[counter];
      end
    end
  end

  // Counters are kept in 16-bit pieces. The carry out of the lowest piece is
  // registered and applied to the upper pieces in the next cycle, and every upper
  // piece keeps its value plus one, which it takes when the carry reaches it. The
  // visible value applies a pending carry through multiplexers only, so it is exact
  // in every cycle. A step must stay below half a piece, so that the lowest piece
  // cannot carry again before its pending carry has been applied.

  // Step the 64-bit counters, which wrap
  reg [STEP_W-1:0] wide_step[0:WIDE_COUNTERS-1];
  reg [WIDE_W-1:0] wide_count_reg[0:WIDE_COUNTERS-1];
  reg [WIDE_W-PIECE_W-1:0] wide_plus_reg[0:WIDE_COUNTERS-1];
  reg [WIDE_COUNTERS-1:0] wide_carry_reg;
  reg [WIDE_PIECES-1:1] wide_reach[0:WIDE_COUNTERS-1];
  reg [WIDE_W-1:0] wide_value[0:WIDE_COUNTERS-1];
  reg [PIECE_W:0] wide_low_sum[0:WIDE_COUNTERS-1];

  always @(*) begin
    wide_step[SENT_PKTS]  = {{(STEP_W - 1) {1'b0}}, sent_valid_reg};
    wide_step[SENT_BYTES] = sent_valid_reg ? sent_length_reg : {STEP_W{1'b0}};
    wide_step[ENQ_PKTS]   = {{(STEP_W - 1) {1'b0}}, enq_count_reg};
  end

  always @(*) begin
    for (counter = 0; counter < WIDE_COUNTERS; counter = counter + 1) begin
      wide_low_sum[counter] = {1'b0, wide_count_reg[counter][PIECE_W-1:0]} +
          {{(PIECE_W + 1 - STEP_W) {1'b0}}, wide_step[counter]};
      wide_reach[counter][1] = wide_carry_reg[counter];
      for (piece = 2; piece < WIDE_PIECES; piece = piece + 1) begin
        wide_reach[counter][piece] = wide_reach[counter][piece-1] &&
            (wide_count_reg[counter][(piece-1)*PIECE_W+:PIECE_W] == PIECE_ONES);
      end
      wide_value[counter] = wide_count_reg[counter];
      for (piece = 1; piece < WIDE_PIECES; piece = piece + 1) begin
        if (wide_reach[counter][piece]) begin
          wide_value[counter][piece*PIECE_W+:PIECE_W] =
              wide_plus_reg[counter][(piece-1)*PIECE_W+:PIECE_W];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wide_carry_reg <= {WIDE_COUNTERS{1'b0}};
      for (counter = 0; counter < WIDE_COUNTERS; counter = counter + 1) begin
        wide_count_reg[counter] <= {WIDE_W{1'b0}};
        wide_plus_reg[counter]  <= WIDE_PLUS_RESET;
      end
    end else begin
      for (counter = 0; counter < WIDE_COUNTERS; counter = counter + 1) begin
        wide_carry_reg[counter] <= wide_low_sum[counter][PIECE_W];
        wide_count_reg[counter][PIECE_W-1:0] <= wide_low_sum[counter][PIECE_W-1:0];
        for (piece = 1; piece < WIDE_PIECES; piece = piece + 1) begin
          if (wide_reach[counter][piece]) begin
            wide_count_reg[counter][piece*PIECE_W+:PIECE_W] <=
                wide_plus_reg[counter][(piece-1)*PIECE_W+:PIECE_W];
            wide_plus_reg[counter][(piece-1)*PIECE_W+:PIECE_W] <=
                wide_plus_reg[counter][(piece-1)*PIECE_W+:PIECE_W] + PIECE_ONE;
          end
        end
      end
    end
  end

  // Step the 32-bit counters, which saturate
  reg [INCREMENT_W-1:0] narrow_step[0:NARROW_COUNTERS-1];
  reg [NARROW_W-1:0] narrow_count_reg[0:NARROW_COUNTERS-1];
  reg [PIECE_W-1:0] narrow_plus_reg[0:NARROW_COUNTERS-1];
  reg [NARROW_COUNTERS-1:0] narrow_carry_reg;
  reg [NARROW_COUNTERS-1:0] narrow_full;
  reg [NARROW_W-1:0] narrow_value[0:NARROW_COUNTERS-1];
  reg [PIECE_W:0] narrow_low_sum[0:NARROW_COUNTERS-1];

  always @(*) begin
    for (counter = 0; counter < DROP_REASONS; counter = counter + 1) begin
      narrow_step[counter] = drop_increment_reg[counter];
    end
    narrow_step[META_ERRORS] = {{(INCREMENT_W - 1) {1'b0}}, meta_error_reg};
  end

  always @(*) begin
    for (counter = 0; counter < NARROW_COUNTERS; counter = counter + 1) begin
      narrow_low_sum[counter] = {1'b0, narrow_count_reg[counter][PIECE_W-1:0]} +
          {{(PIECE_W + 1 - INCREMENT_W) {1'b0}}, narrow_step[counter]};
      narrow_full[counter] = narrow_carry_reg[counter] &&
          (narrow_count_reg[counter][NARROW_W-1:PIECE_W] == PIECE_ONES);
      if (narrow_full[counter]) begin
        narrow_value[counter] = {NARROW_W{1'b1}};
      end else if (narrow_carry_reg[counter]) begin
        narrow_value[counter] = {narrow_plus_reg[counter], narrow_count_reg[counter][PIECE_W-1:0]};
      end else begin
        narrow_value[counter] = narrow_count_reg[counter];
      end
    end
  end

  // Hold a saturated counter at all ones, whatever the lowest piece did meanwhile
  always @(posedge clk) begin
    if (!rst_n) begin
      narrow_carry_reg <= {NARROW_COUNTERS{1'b0}};
      for (counter = 0; counter < NARROW_COUNTERS; counter = counter + 1) begin
        narrow_count_reg[counter] <= {NARROW_W{1'b0}};
        narrow_plus_reg[counter]  <= PIECE_ONE;
      end
    end else begin
      for (counter = 0; counter < NARROW_COUNTERS; counter = counter + 1) begin
        if (narrow_full[counter]) begin
          narrow_carry_reg[counter] <= 1'b0;
          narrow_count_reg[counter] <= {NARROW_W{1'b1}};
        end else begin
          narrow_carry_reg[counter] <= narrow_low_sum[counter][PIECE_W];
          narrow_count_reg[counter][PIECE_W-1:0] <= narrow_low_sum[counter][PIECE_W-1:0];
          if (narrow_carry_reg[counter]) begin
            narrow_count_reg[counter][NARROW_W-1:PIECE_W] <= narrow_plus_reg[counter];
            narrow_plus_reg[counter] <= narrow_plus_reg[counter] + PIECE_ONE;
          end
        end
      end
    end
  end

  // Reading a low word latches its high word
  reg [31:0] sent_pkts_hi_reg;
  reg [31:0] sent_bytes_hi_reg;
  reg [31:0] enq_pkts_hi_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sent_pkts_hi_reg  <= 32'd0;
      sent_bytes_hi_reg <= 32'd0;
      enq_pkts_hi_reg   <= 32'd0;
    end else begin
      if (latch_sent_pkts) begin
        sent_pkts_hi_reg <= wide_value[SENT_PKTS][63:32];
      end
      if (latch_sent_bytes) begin
        sent_bytes_hi_reg <= wide_value[SENT_BYTES][63:32];
      end
      if (latch_enq_pkts) begin
        enq_pkts_hi_reg <= wide_value[ENQ_PKTS][63:32];
      end
    end
  end

  assign sent_pkts_lo  = wide_value[SENT_PKTS][31:0];
  assign sent_pkts_hi  = sent_pkts_hi_reg;
  assign sent_bytes_lo = wide_value[SENT_BYTES][31:0];
  assign sent_bytes_hi = sent_bytes_hi_reg;
  assign enq_pkts_lo   = wide_value[ENQ_PKTS][31:0];
  assign enq_pkts_hi   = enq_pkts_hi_reg;
  assign meta_errors   = narrow_value[META_ERRORS];

  genvar reason;
  generate
    for (reason = 0; reason < DROP_REASONS; reason = reason + 1) begin : g_drop
      assign drop_counts[reason*32+:32] = narrow_value[reason];
    end
  endgenerate

endmodule
