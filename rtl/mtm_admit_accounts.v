// Malaga-TM admission accounts

`include "mtm_defs.vh"

module mtm_admit_accounts #(
    parameter QUEUE_W = `MTM_QUEUE_W,
    parameter BEAM_W  = `MTM_BEAM_W,
    parameter BUF_W   = `MTM_BUF_W,
    parameter REC_W   = `MTM_REC_W,
    parameter ENT_W   = `MTM_ENT_W,
    parameter NBUF_W  = `MTM_LEN_W - 7
) (
    input wire       clk,
    input wire       rst_n,
    input wire       dp_rst,
    input wire       running,
    input wire [5:0] phase,
    input wire [3:0] alpha,

    input wire                   a_valid,
    input wire [     BEAM_W-1:0] a_beam,
    input wire [     NBUF_W-1:0] a_nbuf,
    input wire                   a_pseudo,
    input wire                   a_policed,
    input wire                   a_owner_exists,
    input wire                   a_capable,
    input wire [3*(BUF_W+1)+1:0] a_word,
    input wire [      BUF_W+8:0] a_average,

    input wire       w_below,
    input wire       w_above,
    input wire       w_select,
    input wire       w_ecn,
    input wire [3:0] w_shift,

    input wire                   x_valid,
    input wire [            1:0] x_op,
    input wire                   x_copy,
    input wire                   x_free,
    input wire                   x_entry,
    input wire                   x_same_queue,
    input wire [3*(BUF_W+1)-1:0] x_word,

    input  wire                   free_pending,
    input  wire                   free_commit,
    input  wire [     NBUF_W-1:0] free_nbuf,
    input  wire [2*(BUF_W+1)-1:0] free_word,
    input  wire                   free_arrival,
    output wire [        BUF_W:0] free_charged_new,

    input wire [BEAM_W-1:0] rel_beam,
    input wire [NBUF_W-1:0] rel_nbuf,

    input wire [`MTM_TABLE_W-1:0] host_table,
    input wire                    host_write,
    input wire [`MTM_FIELD_W-1:0] host_field,
    input wire [      BEAM_W-1:0] host_index,
    input wire [         BUF_W:0] host_value,
    input wire [   `MTM_RC_W-1:0] host_code,

    input wire entry_free,

    output wire                   decide,
    output wire                   admit,
    output wire                   charge,
    output wire                   mark,
    output wire                   draw,
    output wire [`MTM_DROP_W-1:0] reason,
    output wire [      BUF_W+8:0] average_new,
    output wire [        BUF_W:0] arrival_usage,
    output wire [        BUF_W:0] arrival_charged,
    output wire [        BUF_W:0] x_new_usage,
    output wire [        BUF_W:0] x_new_charged,
    output wire [        BUF_W:0] host_read_value
);

  localparam NUM_BEAMS = 1 << BEAM_W;
  localparam CNT_W = BUF_W + 1;
  localparam AVG_W = CNT_W + 8;
  localparam REC_CNT_W = REC_W + 1;
  localparam ENT_CNT_W = ENT_W + 1;
  localparam SF_W = CNT_W + QUEUE_W + 1;
  localparam LOW_W = CNT_W + 1;
  localparam HIGH_W = SF_W - LOW_W;
  localparam SCALED_W = CNT_W + 3;
  localparam CLAMP_W = CNT_W + 1;
  localparam LIMIT_W = CNT_W + 2;
  localparam NEED_W = NBUF_W;
  localparam [CNT_W-1:0] TOTAL_BUFFERS = 1 << BUF_W;
  localparam [REC_CNT_W-1:0] TOTAL_RECORDS = 1 << REC_W;
  localparam [ENT_CNT_W-1:0] TOTAL_ENTRIES = 1 << ENT_W;
  localparam [SF_W-1:0] SHARED_RESET = {{(SF_W - CNT_W) {1'b0}}, TOTAL_BUFFERS};
  localparam [3:0] ALPHA_MAX = 4'd9;

  localparam USAGE_LSB = 0;
  localparam CHARGED_LSB = CNT_W;
  localparam RESERVED_LSB = 2 * CNT_W;
  localparam FLUSH_BIT = 3 * CNT_W;
  localparam QUARANTINE_BIT = 3 * CNT_W + 1;

  localparam [1:0] OP_RELEASE = 2'd0;
  localparam [1:0] OP_HOST = 2'd2;

  localparam P_SNAPSHOT = 1;
  localparam P_CAPTURE = 2;
  localparam P_CHECK = 3;
  localparam P_DECIDE = 4;
  localparam P_COMMIT = 5;

  function [SCALED_W-1:0] alpha_scale;
    input [CNT_W-1:0] value;
    input [3:0] exponent;
    reg [SCALED_W-1:0] wide;
    begin
      wide = {{(SCALED_W - CNT_W) {1'b0}}, value};
      case ((exponent > ALPHA_MAX) ? ALPHA_MAX : exponent)
        4'd0: alpha_scale = wide >> 6;
        4'd1: alpha_scale = wide >> 5;
        4'd2: alpha_scale = wide >> 4;
        4'd3: alpha_scale = wide >> 3;
        4'd4: alpha_scale = wide >> 2;
        4'd5: alpha_scale = wide >> 1;
        4'd6: alpha_scale = wide;
        4'd7: alpha_scale = wide << 1;
        4'd8: alpha_scale = wide << 2;
        default: alpha_scale = wide << 3;
      endcase
    end
  endfunction

  // Saturate so that small builds with fewer buffers than a packet can need still work
  function [CNT_W-1:0] as_count;
    input [NBUF_W-1:0] nbuf;
    reg [NBUF_W+CNT_W-1:0] wide;
    begin
      wide = {{CNT_W{1'b0}}, nbuf};
      as_count = (wide > {{NBUF_W{1'b0}}, {CNT_W{1'b1}}}) ? {CNT_W{1'b1}} : wide[CNT_W-1:0];
    end
  endfunction

  // Buffers of a release charged beyond the reservation, min(max(0, c - R), n),
  // from two subtracts side by side
  function [CNT_W:0] shared_return;
    input [CNT_W-1:0] charged;
    input [CNT_W-1:0] reserved;
    input [CNT_W-1:0] nbuf;
    reg [  CNT_W:0] excess;
    reg [CNT_W+1:0] beyond;
    begin
      excess = {1'b0, charged} - {1'b0, reserved};
      beyond = {2'b00, charged} - {2'b00, reserved} - {2'b00, nbuf};
      if (excess[CNT_W] || (excess == {(CNT_W + 1) {1'b0}})) begin
        shared_return = {(CNT_W + 1) {1'b0}};
      end else if (!beyond[CNT_W+1]) begin
        shared_return = {1'b0, nbuf};
      end else begin
        shared_return = excess;
      end
    end
  endfunction

  // Change of the pool when R becomes R', max(0, R - c) - max(0, R' - c)
  function [CNT_W:0] reserved_change;
    input [CNT_W-1:0] charged;
    input [CNT_W-1:0] reserved_old;
    input [CNT_W-1:0] reserved_new;
    reg old_covered;
    reg new_covered;
    begin
      old_covered = (charged >= reserved_old);
      new_covered = (charged >= reserved_new);
      if (old_covered && new_covered) begin
        reserved_change = {(CNT_W + 1) {1'b0}};
      end else if (old_covered) begin
        reserved_change = {1'b0, charged} - {1'b0, reserved_new};
      end else if (new_covered) begin
        reserved_change = {1'b0, reserved_old} - {1'b0, charged};
      end else begin
        reserved_change = {1'b0, reserved_old} - {1'b0, reserved_new};
      end
    end
  endfunction

  wire local_rst_n = rst_n && !dp_rst;

  // Global counts
  reg [REC_CNT_W-1:0] free_records_reg;
  reg [ENT_CNT_W-1:0] free_entries_reg;
  reg [CNT_W-1:0] free_buffers_reg;
  reg [SF_W-1:0] shared_free_reg;
  reg [1:0] shared_carry_reg;
  reg [SF_W-1:0] shared_init_reg;
  reg [1:0] shared_init_carry_reg;
  reg [CNT_W-1:0] beam_usage_reg[0:NUM_BEAMS-1];
  reg [CNT_W-1:0] beam_cap_reg[0:NUM_BEAMS-1];

  integer beam;

  // Arrival fields
  wire [CNT_W-1:0] a_usage = a_word[USAGE_LSB+:CNT_W];
  wire [CNT_W-1:0] a_charged_word = a_word[CHARGED_LSB+:CNT_W];
  wire [CNT_W-1:0] a_reserved = a_word[RESERVED_LSB+:CNT_W];
  wire a_flush = a_word[FLUSH_BIT];
  wire a_quarantine = a_word[QUARANTINE_BIT];
  wire [CNT_W-1:0] a_nbuf_count = as_count(a_nbuf);

  // The pool floored at zero. It never exceeds the total buffers when positive.
  wire shared_negative = shared_free_reg[SF_W-1];
  wire [CNT_W-1:0] shared_floor = shared_negative ? {CNT_W{1'b0}} : shared_free_reg[CNT_W-1:0];

  // Take a snapshot of the flops that the check reads
  wire [SCALED_W-1:0] shared_scaled = alpha_scale(shared_floor, alpha);
  wire scaled_big = |shared_scaled[SCALED_W-1:CLAMP_W];

  reg [CLAMP_W-1:0] s_scaled_reg;
  reg [CNT_W-1:0] s_beam_usage_reg;
  reg [CNT_W-1:0] s_beam_cap_reg;
  reg s_resources_reg;

  always @(posedge clk) begin
    if (phase[P_SNAPSHOT]) begin
      s_scaled_reg <= scaled_big ? {CLAMP_W{1'b1}} : shared_scaled[CLAMP_W-1:0];
      s_beam_usage_reg <= beam_usage_reg[a_beam];
      s_beam_cap_reg <= beam_cap_reg[a_beam];
      s_resources_reg  <= (free_entries_reg != {ENT_CNT_W{1'b0}}) && (a_owner_exists ||
          ((free_records_reg != {REC_CNT_W{1'b0}}) && (free_buffers_reg >= a_nbuf_count)));
    end
  end

  // Take the charged count from the free slot when it holds the same word. The free slot
  // read the word after the previous arrival read it and writes it only in cycle 3.
  reg [CNT_W-1:0] free_charged_new_reg;
  reg free_same_reg;

  always @(posedge clk) begin
    if (phase[P_SNAPSHOT]) begin
      free_same_reg <= free_pending && free_arrival;
    end
  end

  wire [CNT_W-1:0] a_charged = free_same_reg ? free_charged_new_reg : a_charged_word;

  // Prepare the buffer check from the arrival word
  reg [CNT_W:0] c1_gap_reg;
  reg [CNT_W:0] c1_usage_plus_reg;
  reg [CNT_W-1:0] c1_charged_plus_reg;
  reg [LIMIT_W-1:0] c1_limit_reg;
  reg [CNT_W:0] c1_beam_plus_reg;

  always @(posedge clk) begin
    if (phase[P_CAPTURE]) begin
      c1_gap_reg          <= {1'b0, a_reserved} - {1'b0, a_charged};
      c1_usage_plus_reg   <= {1'b0, a_usage} + {1'b0, a_nbuf_count};
      c1_charged_plus_reg <= a_charged + a_nbuf_count;
      c1_limit_reg        <= {2'b00, a_reserved} + {1'b0, s_scaled_reg};
      c1_beam_plus_reg    <= {1'b0, s_beam_usage_reg} + {1'b0, a_nbuf_count};
    end
  end

  // Make the compares. Beyond the reservation the pool gives n - unused, which is
  // below n, so the pool check needs only narrow operands.
  wire gap_negative = c1_gap_reg[CNT_W];
  wire within_reservation = !gap_negative && (c1_gap_reg[CNT_W-1:0] >= a_nbuf_count);
  wire [NEED_W-1:0] nbuf_small;
  wire [NEED_W-1:0] gap_small;
  wire [NEED_W-1:0] need;
  wire shared_enough;

  generate
    if (CNT_W >= NEED_W) begin : g_narrow
      assign nbuf_small = a_nbuf_count[NEED_W-1:0];
      assign gap_small = c1_gap_reg[NEED_W-1:0];
      assign shared_enough = (shared_floor >= {{(CNT_W - NEED_W) {1'b0}}, need});
    end else begin : g_wide
      assign nbuf_small = {{(NEED_W - CNT_W) {1'b0}}, a_nbuf_count};
      assign gap_small = {{(NEED_W - CNT_W) {1'b0}}, c1_gap_reg[CNT_W-1:0]};
      assign shared_enough = ({{(NEED_W - CNT_W) {1'b0}}, shared_floor} >= need);
    end
  endgenerate

  wire [NEED_W-1:0] unused_small = gap_negative ? {NEED_W{1'b0}} : gap_small;
  assign need = nbuf_small - unused_small;

  reg chk_within_reg;
  reg chk_threshold_reg;
  reg chk_beam_reg;
  reg chk_shared_reg;
  reg [NEED_W-1:0] shared_need_reg;

  always @(posedge clk) begin
    if (phase[P_CHECK]) begin
      chk_within_reg    <= within_reservation && !a_owner_exists;
      chk_threshold_reg <= {1'b0, c1_usage_plus_reg} <= c1_limit_reg;
      chk_beam_reg      <= c1_beam_plus_reg <= {1'b0, s_beam_cap_reg};
      chk_shared_reg    <= a_owner_exists || (!shared_negative && shared_enough);
      shared_need_reg   <= need;
    end
  end

  // Tell whether the bits that a shift drops from one word are below those of another
  function ewma_borrow;
    input [AVG_W-1:0] usage;
    input [AVG_W-1:0] average;
    input [3:0] shift;
    reg [AVG_W-1:0] dropped;
    begin
      dropped = ~({AVG_W{1'b1}} << shift);
      ewma_borrow = (usage & dropped) < (average & dropped);
    end
  endfunction

  // Update the average with the usage before the copy. Adding the shifted usage, less
  // the shifted average and the borrow, keeps the subtraction out of the shift's cycle.
  wire [AVG_W-1:0] a_usage_scaled = {a_usage, 8'd0};
  reg  [AVG_W-1:0] usage_shifted_reg;
  reg  [AVG_W-1:0] average_shifted_reg;
  reg              ewma_borrow_reg;
  reg  [AVG_W-1:0] average_new_reg;

  always @(posedge clk) begin
    if (phase[P_CAPTURE]) begin
      usage_shifted_reg   <= a_usage_scaled >> w_shift;
      average_shifted_reg <= a_average >> w_shift;
      ewma_borrow_reg     <= ewma_borrow(a_usage_scaled, a_average, w_shift);
    end
    if (phase[P_CHECK]) begin
      average_new_reg <= a_average + usage_shifted_reg - average_shifted_reg -
          {{(AVG_W - 1) {1'b0}}, ewma_borrow_reg};
    end
  end

  assign average_new = average_new_reg;

  // Decide the arrival. WRED comes last and draws only between its thresholds.
  wire buffer_ok = chk_within_reg || (chk_threshold_reg && chk_beam_reg && chk_shared_reg);
  wire wred_select = w_above || (!w_below && w_select);
  wire wred_mark = wred_select && w_ecn && a_capable;
  reg admit_now;
  reg reached_wred;
  reg [`MTM_DROP_W-1:0] reason_now;

  always @(*) begin
    admit_now    = 1'b0;
    reached_wred = 1'b0;
    reason_now   = `MTM_DROP_THRESHOLD;
    if (a_pseudo) begin
      reason_now = a_policed ? `MTM_DROP_POLICED : `MTM_DROP_ERROR;
    end else if (a_flush) begin
      reason_now = `MTM_DROP_FLUSH;
    end else if (a_quarantine) begin
      reason_now = `MTM_DROP_ERROR;
    end else if (!s_resources_reg) begin
      reason_now = `MTM_DROP_EXHAUSTED;
    end else if (buffer_ok) begin
      reached_wred = 1'b1;
      reason_now   = `MTM_DROP_WRED;
      admit_now    = !wred_select || wred_mark;
    end
  end

  // The decision leaves dp_rst out, which fans out over the whole block. Every
  // register that it moves is cleared by dp_rst first.
  wire decide_now = a_valid && phase[P_DECIDE];
  wire take_now = decide_now && admit_now;
  wire charge_now = take_now && !a_owner_exists;

  assign decide          = decide_now;
  assign admit           = admit_now;
  assign charge          = admit_now && !a_owner_exists;
  assign mark            = admit_now && wred_mark;
  assign draw            = decide_now && reached_wred && !w_below && !w_above;
  assign reason          = reason_now;
  assign arrival_usage   = c1_usage_plus_reg[CNT_W-1:0];
  assign arrival_charged = c1_charged_plus_reg;

  // Work out the other slot both from its word and from the arrival result, register
  // both and pick one once the arrival is decided. Picking before the subtracts would
  // let synthesis share them behind the select.
  wire [CNT_W-1:0] x_usage_word = x_word[USAGE_LSB+:CNT_W];
  wire [CNT_W-1:0] x_charged_word = x_word[CHARGED_LSB+:CNT_W];
  wire [CNT_W-1:0] x_reserved = x_word[RESERVED_LSB+:CNT_W];
  wire [CNT_W-1:0] rel_nbuf_count = as_count(rel_nbuf);
  wire x_release = (x_op == OP_RELEASE);

  reg [CNT_W:0] return_word_reg;
  reg [CNT_W:0] return_forward_reg;
  reg [CNT_W:0] change_word_reg;
  reg [CNT_W:0] change_forward_reg;
  reg [CNT_W:0] init_change_reg;
  reg [CNT_W-1:0] usage_word_reg;
  reg [CNT_W-1:0] usage_forward_reg;
  reg [CNT_W-1:0] charged_word_reg;
  reg [CNT_W-1:0] charged_forward_reg;
  reg [CNT_W-1:0] beam_word_reg;
  reg [CNT_W-1:0] beam_forward_reg;

  always @(posedge clk) begin
    if (phase[P_CHECK]) begin
      return_word_reg <= shared_return(x_charged_word, x_reserved, rel_nbuf_count);
      return_forward_reg <= shared_return(c1_charged_plus_reg, x_reserved, rel_nbuf_count);
      change_word_reg <= reserved_change(x_charged_word, x_reserved, host_value);
      change_forward_reg <= reserved_change(c1_charged_plus_reg, x_reserved, host_value);
      init_change_reg <= {1'b0, x_reserved} - {1'b0, host_value};
      usage_word_reg <= x_usage_word - rel_nbuf_count;
      usage_forward_reg <= c1_usage_plus_reg[CNT_W-1:0] - rel_nbuf_count;
      charged_word_reg <= x_charged_word - rel_nbuf_count;
      charged_forward_reg <= c1_charged_plus_reg - rel_nbuf_count;
      beam_word_reg <= beam_usage_reg[rel_beam] - rel_nbuf_count;
      beam_forward_reg <= c1_beam_plus_reg[CNT_W-1:0] - rel_nbuf_count;
    end
  end

  // These results are registered only in the decide cycle, so the selects leave the
  // phase out
  wire admit_here = a_valid && admit_now;
  wire forward = admit_here && x_same_queue;
  wire forward_charged = forward && !a_owner_exists;
  wire [CNT_W-1:0] x_usage = forward ? c1_usage_plus_reg[CNT_W-1:0] : x_usage_word;
  wire [CNT_W-1:0] x_charged = forward_charged ? c1_charged_plus_reg : x_charged_word;
  wire beam_forward = admit_here && (rel_beam == a_beam);

  reg [CNT_W-1:0] host_read;

  always @(*) begin
    if (host_table == `MTM_TBL_BEAM_CAP) begin
      host_read = (host_field == `MTM_FLD_BC_CAP) ? beam_cap_reg[host_index] :
          beam_usage_reg[host_index];
    end else if (host_field == `MTM_FLD_AQ_RESERVED) begin
      host_read = x_reserved;
    end else if (host_field == `MTM_FLD_AQ_USAGE) begin
      host_read = x_usage;
    end else begin
      host_read = x_charged;
    end
  end

  reg [CNT_W-1:0] x_new_usage_reg;
  reg [CNT_W-1:0] x_new_charged_reg;
  reg [  CNT_W:0] x_delta_reg;
  reg [CNT_W-1:0] rel_beam_new_reg;
  reg [CNT_W-1:0] host_read_reg;

  always @(posedge clk) begin
    if (phase[P_DECIDE]) begin
      x_new_usage_reg <= forward ? usage_forward_reg : usage_word_reg;
      x_new_charged_reg <= forward_charged ? charged_forward_reg : charged_word_reg;
      x_delta_reg       <= x_release ? (forward_charged ? return_forward_reg : return_word_reg) :
          (forward_charged ? change_forward_reg : change_word_reg);
      rel_beam_new_reg <= beam_forward ? beam_forward_reg : beam_word_reg;
      host_read_reg <= host_read;
    end
  end

  assign x_new_usage     = x_new_usage_reg;
  assign x_new_charged   = x_new_charged_reg;
  assign host_read_value = host_read_reg;

  // Work out the record free of the free slot. The arrival of the frame it was read in
  // may have charged the same word, and then its count is taken instead.
  reg  [CNT_W-1:0] free_charged_reg;
  reg  [CNT_W-1:0] free_reserved_reg;
  reg  [  CNT_W:0] free_return_reg;

  wire [CNT_W-1:0] free_nbuf_count = as_count(free_nbuf);

  always @(posedge clk) begin
    if (free_pending && phase[P_DECIDE]) begin
      free_charged_reg  <= (charge_now && free_arrival) ? c1_charged_plus_reg :
          free_word[CNT_W-1:0];
      free_reserved_reg <= free_word[2*CNT_W-1:CNT_W];
    end
    if (free_pending && phase[P_COMMIT]) begin
      free_return_reg      <= shared_return(free_charged_reg, free_reserved_reg, free_nbuf_count);
      free_charged_new_reg <= free_charged_reg - free_nbuf_count;
    end
  end

  assign free_charged_new = free_charged_new_reg;

  // Commit the other slot
  wire host_ok = (host_code == `MTM_RC_OK);
  wire x_commit = x_valid && phase[P_COMMIT] && running;
  wire release_free = x_commit && x_release && x_free;
  wire release_copy = x_commit && x_release && x_copy;
  wire release_entry = x_commit && x_release && x_entry;
  wire commit_reserved = x_commit && (x_op == OP_HOST) && host_ok && host_write &&
      (host_table == `MTM_TBL_ADMIT_QUEUE) && (host_field == `MTM_FLD_AQ_RESERVED);
  wire commit_cap = x_commit && (x_op == OP_HOST) && host_ok && host_write &&
      (host_table == `MTM_TBL_BEAM_CAP);

  // Register the net change of the free entries ahead of its add
  localparam ENTRY_STEP_W = 3;

  reg [ENTRY_STEP_W-1:0] entry_step_reg;

  always @(posedge clk) begin
    if (!local_rst_n) begin
      entry_step_reg <= {ENTRY_STEP_W{1'b0}};
    end else begin
      entry_step_reg <= {{(ENTRY_STEP_W - 1) {1'b0}}, entry_free} +
          {{(ENTRY_STEP_W - 1) {1'b0}}, release_entry} - {{(ENTRY_STEP_W - 1) {1'b0}}, take_now};
    end
  end

  // Work out the net change of the free records and buffers in the decide cycle,
  // from small operands, and add it in the commit cycle. An update that selects
  // between a take and a release gets its adders shared by synthesis, which puts the
  // select in front of the carry chain.
  wire release_ahead = x_valid && x_release && x_free;
  wire [CNT_W-1:0] buffers_back = release_ahead ? rel_nbuf_count : {CNT_W{1'b0}};
  wire [CNT_W-1:0] buffers_taken = charge_now ? a_nbuf_count : {CNT_W{1'b0}};

  reg [CNT_W-1:0] buffers_step_reg;
  reg [1:0] records_step_reg;

  always @(posedge clk) begin
    if (!local_rst_n) begin
      buffers_step_reg <= {CNT_W{1'b0}};
      records_step_reg <= 2'b00;
    end else if (phase[P_DECIDE]) begin
      buffers_step_reg <= buffers_back - buffers_taken;
      records_step_reg <= {1'b0, release_ahead} - {1'b0, charge_now};
    end
  end

  always @(posedge clk) begin
    if (!local_rst_n) begin
      free_records_reg <= TOTAL_RECORDS;
      free_buffers_reg <= TOTAL_BUFFERS;
    end else if (phase[P_COMMIT]) begin
      free_records_reg <= free_records_reg +
          {{(REC_CNT_W - 1) {records_step_reg[1]}}, records_step_reg[0]};
      free_buffers_reg <= free_buffers_reg + buffers_step_reg;
    end else if (free_commit) begin
      free_records_reg <= free_records_reg + 1'b1;
      free_buffers_reg <= free_buffers_reg + free_nbuf_count;
    end
  end

  always @(posedge clk) begin
    if (!local_rst_n) begin
      free_entries_reg <= TOTAL_ENTRIES;
    end else begin
      free_entries_reg <= free_entries_reg +
          {{(ENT_CNT_W - ENTRY_STEP_W) {entry_step_reg[ENTRY_STEP_W-1]}}, entry_step_reg};
    end
  end

  // The pool sum is wide, so a change is made to its low part and the carry or
  // borrow reaches the high part one cycle later. The sum is read only in the middle
  // of a frame, long after. The sum that dp_rst restores, the total less every
  // reservation, is kept the same way.
  wire [LOW_W:0] shared_low_less = {1'b0, shared_free_reg[LOW_W-1:0]} -
      {{(LOW_W + 1 - NEED_W) {1'b0}}, shared_need_reg};
  wire [LOW_W:0] shared_low_sum = {1'b0, shared_free_reg[LOW_W-1:0]} + {1'b0, x_delta_reg};
  wire [1:0] shared_low_carry = {1'b0, shared_low_sum[LOW_W]} - {1'b0, x_delta_reg[CNT_W]};
  wire [LOW_W:0] shared_low_freed = {1'b0, shared_free_reg[LOW_W-1:0]} + {1'b0, free_return_reg};
  wire [LOW_W:0] init_low_sum = {1'b0, shared_init_reg[LOW_W-1:0]} + {1'b0, init_change_reg};
  wire [1:0] init_low_carry = {1'b0, init_low_sum[LOW_W]} - {1'b0, init_change_reg[CNT_W]};
  wire [HIGH_W-1:0] shared_high_step = {{(HIGH_W - 1) {shared_carry_reg[1]}}, shared_carry_reg[0]};
  wire [HIGH_W-1:0] init_high_step = {
    {(HIGH_W - 1) {shared_init_carry_reg[1]}}, shared_init_carry_reg[0]
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      shared_free_reg  <= SHARED_RESET;
      shared_carry_reg <= 2'b00;
    end else if (dp_rst) begin
      shared_free_reg  <= shared_init_reg;
      shared_carry_reg <= shared_init_carry_reg;
    end else begin
      shared_free_reg[SF_W-1:LOW_W] <= shared_free_reg[SF_W-1:LOW_W] + shared_high_step;
      shared_carry_reg <= 2'b00;
      if (charge_now && !chk_within_reg) begin
        shared_free_reg[LOW_W-1:0] <= shared_low_less[LOW_W-1:0];
        shared_carry_reg <= {2{shared_low_less[LOW_W]}};
      end else if (release_free || commit_reserved) begin
        shared_free_reg[LOW_W-1:0] <= shared_low_sum[LOW_W-1:0];
        shared_carry_reg <= shared_low_carry;
      end else if (free_commit) begin
        shared_free_reg[LOW_W-1:0] <= shared_low_freed[LOW_W-1:0];
        shared_carry_reg <= {1'b0, shared_low_freed[LOW_W]};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      shared_init_reg       <= SHARED_RESET;
      shared_init_carry_reg <= 2'b00;
    end else begin
      shared_init_reg[SF_W-1:LOW_W] <= shared_init_reg[SF_W-1:LOW_W] + init_high_step;
      shared_init_carry_reg <= 2'b00;
      if (commit_reserved) begin
        shared_init_reg[LOW_W-1:0] <= init_low_sum[LOW_W-1:0];
        shared_init_carry_reg <= init_low_carry;
      end
    end
  end

  // Keep beam usage and caps
  always @(posedge clk) begin
    if (!local_rst_n) begin
      for (beam = 0; beam < NUM_BEAMS; beam = beam + 1) begin
        beam_usage_reg[beam] <= {CNT_W{1'b0}};
      end
    end else if (take_now) begin
      beam_usage_reg[a_beam] <= c1_beam_plus_reg[CNT_W-1:0];
    end else if (release_copy) begin
      beam_usage_reg[rel_beam] <= rel_beam_new_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (beam = 0; beam < NUM_BEAMS; beam = beam + 1) begin
        beam_cap_reg[beam] <= TOTAL_BUFFERS;
      end
    end else if (commit_cap) begin
      beam_cap_reg[host_index] <= host_value;
    end
  end

endmodule
