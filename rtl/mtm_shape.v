// Malaga-TM shaper

`include "mtm_defs.vh"

module mtm_shape #(
    parameter QUEUE_W = `MTM_QUEUE_W,
    parameter BEAM_W  = `MTM_BEAM_W
) (
    input  wire clk,
    input  wire rst_n,
    input  wire dp_rst,
    output wire init_done,

    input wire                  dc_valid,
    input wire [   QUEUE_W-1:0] dc_queue,
    input wire [`MTM_LEN_W-1:0] dc_length,

    output wire [(1<<QUEUE_W)-1:0] sh_queue_ok,
    output wire [ (1<<BEAM_W)-1:0] sh_cir_ok,
    output wire [ (1<<BEAM_W)-1:0] sh_pir_ok,
    output wire                    sh_link_ok,

    input wire                  sc_valid,
    input wire [    BEAM_W-1:0] sc_beam,
    input wire [`MTM_LEN_W-1:0] sc_length,
    input wire [`MTM_LEN_W-1:0] sc_sent,

    output wire [`MTM_CHARGE_FREE_W-1:0] ch_free_count,

    input  wire commit_pulse,
    output wire shadow_busy,

    input  wire                    host_req_valid,
    output wire                    host_req_ready,
    input  wire [`MTM_TABLE_W-1:0] host_req_table,
    input  wire [   `MTM_OP_W-1:0] host_req_op,
    input  wire [`MTM_FIELD_W-1:0] host_req_field,
    input  wire [            15:0] host_req_index,
    input  wire [            63:0] host_req_data,
    output wire                    host_rsp_valid,
    output wire [   `MTM_RC_W-1:0] host_rsp_code,
    output wire [            63:0] host_rsp_data
);

  localparam CLASS_W = QUEUE_W - BEAM_W;
  localparam NUM_QUEUES = 1 << QUEUE_W;
  localparam NUM_BEAMS = 1 << BEAM_W;
  localparam LEN_W = `MTM_LEN_W;
  localparam TOKEN_W = `MTM_TOKEN_W;
  localparam RATE_W = `MTM_RATE_W;
  localparam DEPTH_W = `MTM_DEPTH_W;
  localparam FRAC = `MTM_RATE_FRAC;
  localparam RC_W = `MTM_RC_W;
  localparam INT_W = TOKEN_W - FRAC;
  localparam TIME_W = 16;
  localparam LINK_OWED_W = LEN_W + BEAM_W + 2;
  localparam LIMIT_W = INT_W + 1;
  localparam ROOM_LOW_W = LEN_W;
  localparam ROOM_HIGH_W = LIMIT_W - ROOM_LOW_W;

  localparam [RATE_W-1:0] RESET_RATE = {RATE_W{1'b1}};
  localparam [DEPTH_W-1:0] RESET_DEPTH = 24'd16384;
  localparam [RATE_W-1:0] MAX_VALUE = {RATE_W{1'b1}};

  localparam [1:0] HOST_TOKENS = 2'd0;
  localparam [1:0] HOST_READ = 2'd1;
  localparam [1:0] HOST_WRITE = 2'd2;

  // Cycle counter, commit cycle and bank select
  reg [TIME_W-1:0] time_reg;
  reg [TIME_W-1:0] commit_time_reg;
  reg bank_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      time_reg        <= {TIME_W{1'b0}};
      commit_time_reg <= {TIME_W{1'b0}};
      bank_reg        <= 1'b0;
    end else begin
      time_reg <= time_reg + 1'b1;
      if (commit_pulse) begin
        commit_time_reg <= time_reg;
        bank_reg        <= !bank_reg;
      end
    end
  end

  // Register the decision and close buses. A decision still reaches the bits in
  // the cycle after it is taken, as the scheduler's two cycles allow.
  reg dc_valid_reg;
  reg [QUEUE_W-1:0] dc_queue_reg;
  reg [LEN_W-1:0] dc_length_reg;
  reg sc_valid_reg;
  reg [BEAM_W-1:0] sc_beam_reg;
  reg [LEN_W-1:0] sc_length_reg;
  reg [LEN_W-1:0] sc_sent_reg;

  always @(posedge clk) begin
    if (!rst_n || dp_rst) begin
      dc_valid_reg <= 1'b0;
      sc_valid_reg <= 1'b0;
    end else begin
      dc_valid_reg <= dc_valid;
      sc_valid_reg <= sc_valid;
    end
  end

  always @(posedge clk) begin
    dc_queue_reg  <= dc_queue;
    dc_length_reg <= dc_length;
    sc_beam_reg   <= sc_beam;
    sc_length_reg <= sc_length;
    sc_sent_reg   <= sc_sent;
  end

  wire beam_sync_busy;
  wire queue_sync_busy;
  wire shadow_locked = beam_sync_busy || queue_sync_busy;

  assign shadow_busy = shadow_locked;

  // Decode a host request
  wire table_beam = host_req_table == `MTM_TBL_SHAPE_BEAM;
  wire table_queue = host_req_table == `MTM_TBL_SHAPE_QUEUE;
  wire table_link = host_req_table == `MTM_TBL_SHAPE_LINK;
  wire op_read = host_req_op == `MTM_OP_READ;
  wire op_write = host_req_op == `MTM_OP_WRITE;
  wire beam_tokens = host_req_field == `MTM_FLD_SHB_CIR_TOKENS ||
      host_req_field == `MTM_FLD_SHB_PIR_TOKENS;
  wire beam_param = host_req_field <= `MTM_FLD_SHB_PBS;
  wire other_tokens = host_req_field == `MTM_FLD_SHQ_TOKENS;
  wire other_param = host_req_field <= `MTM_FLD_SHQ_DEPTH;
  wire field_tokens = table_beam ? beam_tokens : other_tokens;
  wire field_param = table_beam ? beam_param : other_param;
  wire index_ok = table_beam ? host_req_index < NUM_BEAMS :
      table_queue ? host_req_index < NUM_QUEUES : host_req_index == 16'd0;
  wire [RATE_W-1:0] host_value = (host_req_data > {{(64 - RATE_W) {1'b0}}, MAX_VALUE}) ?
      MAX_VALUE : host_req_data[RATE_W-1:0];

  reg [RC_W-1:0] request_code;

  always @(*) begin
    if (!init_done) begin
      request_code = `MTM_RC_BUSY;
    end else if (!table_beam && !table_queue && !table_link) begin
      request_code = `MTM_RC_BAD_TABLE;
    end else if (!op_read && !op_write) begin
      request_code = `MTM_RC_BAD_OP;
    end else if (!(field_param || (field_tokens && op_read))) begin
      request_code = `MTM_RC_BAD_FIELD;
    end else if (!index_ok) begin
      request_code = `MTM_RC_BAD_INDEX;
    end else begin
      request_code = `MTM_RC_OK;
    end
  end

  // Hold one request for an engine; every other request is answered at once
  reg pend_beam_reg;
  reg pend_queue_reg;
  reg [1:0] pend_kind_reg;
  reg [1:0] pend_field_reg;
  reg [QUEUE_W-1:0] pend_index_reg;
  reg [RATE_W-1:0] pend_value_reg;
  wire beam_ready;
  wire queue_ready;
  wire beam_done;
  wire queue_done;
  wire beam_busy;
  wire queue_busy;
  wire [TOKEN_W-1:0] beam_data;
  wire [TOKEN_W-1:0] queue_data;

  wire answer_pending;
  wire idle = !pend_beam_reg && !pend_queue_reg && !answer_pending;
  assign host_req_ready = idle;
  wire take = host_req_valid && idle;
  wire to_engine = request_code == `MTM_RC_OK && !table_link;
  wire [1:0] request_kind = field_tokens ? HOST_TOKENS : op_write ? HOST_WRITE : HOST_READ;

  always @(posedge clk) begin
    if (!rst_n) begin
      pend_beam_reg  <= 1'b0;
      pend_queue_reg <= 1'b0;
    end else begin
      if (take && to_engine) begin
        pend_beam_reg  <= table_beam;
        pend_queue_reg <= table_queue;
      end else begin
        if (beam_ready) begin
          pend_beam_reg <= 1'b0;
        end
        if (queue_ready) begin
          pend_queue_reg <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (take) begin
      pend_kind_reg <= request_kind;
      pend_field_reg <= table_beam ? (field_tokens ? {1'b0, host_req_field == `MTM_FLD_SHB_PIR_TOKENS} :
                                      host_req_field[1:0]) : {1'b0, host_req_field[0]};
      pend_index_reg <= host_req_index[QUEUE_W-1:0];
      pend_value_reg <= host_value;
    end
  end

  // Link parameters in flops; a commit copies the shadow into the active set.
  // The depth change that a commit would make is kept ready for the bucket, its
  // low and high parts apart, as the bucket's room is kept.
  reg [RATE_W-1:0] link_rate_reg;
  reg [DEPTH_W-1:0] link_depth_reg;
  reg [RATE_W-1:0] link_shadow_rate_reg;
  reg [DEPTH_W-1:0] link_shadow_depth_reg;
  reg [ROOM_LOW_W:0] link_change_low_reg;
  reg [ROOM_HIGH_W-1:0] link_change_high_reg;
  wire link_locked = shadow_locked || commit_pulse;
  wire link_access = take && request_code == `MTM_RC_OK && table_link;
  wire link_write = link_access && op_write && !link_locked;

  always @(posedge clk) begin
    if (!rst_n) begin
      link_rate_reg         <= RESET_RATE;
      link_depth_reg        <= RESET_DEPTH;
      link_shadow_rate_reg  <= RESET_RATE;
      link_shadow_depth_reg <= RESET_DEPTH;
      link_change_low_reg   <= {(ROOM_LOW_W + 1) {1'b0}};
      link_change_high_reg  <= {ROOM_HIGH_W{1'b0}};
    end else begin
      if (commit_pulse) begin
        link_rate_reg        <= link_shadow_rate_reg;
        link_depth_reg       <= link_shadow_depth_reg;
        link_change_low_reg  <= {(ROOM_LOW_W + 1) {1'b0}};
        link_change_high_reg <= {ROOM_HIGH_W{1'b0}};
      end
      if (link_write && host_req_field == `MTM_FLD_SHL_RATE) begin
        link_shadow_rate_reg <= host_value;
      end
      if (link_write && host_req_field == `MTM_FLD_SHL_DEPTH) begin
        link_shadow_depth_reg <= host_value;
        link_change_low_reg <= {1'b0, host_value[ROOM_LOW_W-1:0]} -
            {1'b0, link_depth_reg[ROOM_LOW_W-1:0]};
        link_change_high_reg <= {{(LIMIT_W - DEPTH_W) {1'b0}}, host_value[DEPTH_W-1:ROOM_LOW_W]} -
            {{(LIMIT_W - DEPTH_W) {1'b0}}, link_depth_reg[DEPTH_W-1:ROOM_LOW_W]};
      end
    end
  end

  // Refill the link bucket every cycle and charge it as each copy closes. The
  // bucket is kept as its whole bytes below the depth (the room) and the
  // fraction that the next refill will leave, with its carry. The charge and the
  // cap have no fraction bits, so the carry is ready at the clock edge.
  //
  // The room is split into a low part of ROOM_LOW_W bits and a high part, and
  // the carry between them is added to the high part a cycle later, because
  // the full-width sum is too slow for one cycle. The room is then
  // (high + pending carry) * 2^ROOM_LOW_W + low.
  localparam LOW_SUM_W = ROOM_LOW_W + 3;
  localparam PENDING_W = LOW_SUM_W - ROOM_LOW_W;
  localparam STEP_W = RATE_W - FRAC + 2;

  reg signed [ROOM_HIGH_W-1:0] link_high_reg;
  reg [ROOM_LOW_W-1:0] link_low_reg;
  reg signed [PENDING_W-1:0] link_pending_reg;
  reg [FRAC:0] link_fraction_sum_reg;
  reg [LINK_OWED_W-1:0] link_owed_reg;
  reg link_ok_reg;

  // Keep the next fraction for the shadow rate in a register of its own, and
  // take it in the cycle after a commit. The pulse arrives too late for the
  // fraction's adder, and synthesis shares the two sums of the fraction and
  // steers the rate operand with the pulse unless each sum is registered.
  reg link_committed_reg;
  reg [FRAC:0] link_fraction_shadow_reg;

  wire [FRAC:0] link_fraction_sum = link_committed_reg ? link_fraction_shadow_reg :
      link_fraction_sum_reg;

  wire link_carry = link_fraction_sum[FRAC];
  wire [LEN_W-1:0] link_charge = sc_valid_reg ? sc_sent_reg : {LEN_W{1'b0}};

  // Test the true high part for zero and sign against the pending carry
  wire pending_zero = link_pending_reg == {PENDING_W{1'b0}};
  wire pending_one = link_pending_reg == {{(PENDING_W - 1) {1'b0}}, 1'b1};
  wire pending_two = link_pending_reg == {{(PENDING_W - 2) {1'b0}}, 2'b10};
  wire pending_minus = link_pending_reg == {PENDING_W{1'b1}};
  wire pending_minus_two = link_pending_reg == {{(PENDING_W - 1) {1'b1}}, 1'b0};
  wire high_zero = link_high_reg == {ROOM_HIGH_W{1'b0}};
  wire high_minus_one = link_high_reg == {ROOM_HIGH_W{1'b1}};
  wire high_minus_two = link_high_reg == {{(ROOM_HIGH_W - 1) {1'b1}}, 1'b0};
  wire high_one = link_high_reg == {{(ROOM_HIGH_W - 1) {1'b0}}, 1'b1};
  wire high_two = link_high_reg == {{(ROOM_HIGH_W - 2) {1'b0}}, 2'b10};
  wire high_negative = link_high_reg[ROOM_HIGH_W-1];
  wire true_high_zero = (pending_zero && high_zero) || (pending_one && high_minus_one) ||
      (pending_two && high_minus_two) || (pending_minus && high_one) ||
      (pending_minus_two && high_two);
  wire true_high_negative = (pending_zero && high_negative) ||
      (pending_one && high_negative && !high_minus_one) ||
      (pending_two && high_negative && !high_minus_one && !high_minus_two) ||
      (pending_minus && (high_negative || high_zero)) ||
      (pending_minus_two && (high_negative || high_zero || high_one));

  // Cap when the room is below the refill's whole bytes, or equal with a
  // fraction left
  wire link_fraction_left = link_fraction_sum[FRAC-1:0] != {FRAC{1'b0}};
  wire [STEP_W-1:0] low_over_rate = {1'b0, link_low_reg[STEP_W-2:0]} -
      {2'b00, link_rate_reg[RATE_W-1:FRAC]};
  wire low_small = link_low_reg[ROOM_LOW_W-1:STEP_W-1] == {(ROOM_LOW_W - STEP_W + 1) {1'b0}};
  wire low_below = low_over_rate[STEP_W-1] ||
      (low_over_rate == {STEP_W{1'b0}} && (link_carry || link_fraction_left)) ||
      (low_over_rate == {{(STEP_W - 1) {1'b0}}, 1'b1} && link_carry && link_fraction_left);
  wire link_over = true_high_negative || (true_high_zero && low_small && low_below);

  // Take the refill off the room and add the charge, and for a commit the
  // change of depth. Every outcome of the cap and the commit is summed in
  // parallel and the two only select, because both arrive too late to feed
  // the adders.
  wire [LOW_SUM_W-1:0] low_room = {{(LOW_SUM_W - ROOM_LOW_W) {1'b0}}, link_low_reg};
  wire [LOW_SUM_W-1:0] low_refill = ~{{(LOW_SUM_W - RATE_W + FRAC) {1'b0}}, link_rate_reg[RATE_W-1:FRAC]};
  wire [LOW_SUM_W-1:0] low_charge = {{(LOW_SUM_W - LEN_W) {1'b0}}, link_charge};
  wire [LOW_SUM_W-1:0] low_change = {
    {(LOW_SUM_W - ROOM_LOW_W - 1) {link_change_low_reg[ROOM_LOW_W]}}, link_change_low_reg
  };
  wire [LOW_SUM_W-1:0] low_open = low_room + low_refill + low_charge +
      {{(LOW_SUM_W - 1) {1'b0}}, !link_carry};
  wire [LOW_SUM_W-1:0] low_open_change = low_open + low_change;
  wire [LOW_SUM_W-1:0] low_capped_change = low_charge + low_change;
  reg [LOW_SUM_W-1:0] low_sum;

  always @(*) begin
    case ({
      link_over, commit_pulse
    })
      2'b00:   low_sum = low_open;
      2'b01:   low_sum = low_open_change;
      2'b10:   low_sum = low_charge;
      default: low_sum = low_capped_change;
    endcase
  end

  wire [ROOM_HIGH_W-1:0] high_open = link_high_reg +
      {{(ROOM_HIGH_W - PENDING_W) {link_pending_reg[PENDING_W-1]}}, link_pending_reg};
  wire [ROOM_HIGH_W-1:0] high_open_change = high_open + link_change_high_reg;
  reg [ROOM_HIGH_W-1:0] high_next;

  always @(*) begin
    case ({
      link_over, commit_pulse
    })
      2'b00:   high_next = high_open;
      2'b01:   high_next = high_open_change;
      2'b10:   high_next = {ROOM_HIGH_W{1'b0}};
      default: high_next = link_change_high_reg;
    endcase
  end

  // Fraction and step, with the new rate from a commit on
  wire [FRAC:0] link_sum_active = {1'b0, link_fraction_sum[FRAC-1:0]} +
      {1'b0, link_rate_reg[FRAC-1:0]};
  wire [FRAC:0] link_sum_shadow = {1'b0, link_fraction_sum[FRAC-1:0]} +
      {1'b0, link_shadow_rate_reg[FRAC-1:0]};
  wire [FRAC:0] link_sum_next = link_over ? {1'b0, link_rate_reg[FRAC-1:0]} : link_sum_active;
  wire [FRAC:0] link_sum_next_shadow = link_over ? {1'b0, link_shadow_rate_reg[FRAC-1:0]} :
      link_sum_shadow;

  always @(posedge clk) begin
    if (!rst_n) begin
      link_high_reg            <= {ROOM_HIGH_W{1'b0}};
      link_low_reg             <= {ROOM_LOW_W{1'b0}};
      link_pending_reg         <= {PENDING_W{1'b0}};
      link_fraction_sum_reg    <= {1'b0, RESET_RATE[FRAC-1:0]};
      link_fraction_shadow_reg <= {1'b0, RESET_RATE[FRAC-1:0]};
      link_committed_reg       <= 1'b0;
    end else begin
      link_high_reg            <= high_next;
      link_low_reg             <= low_sum[ROOM_LOW_W-1:0];
      link_pending_reg         <= low_sum[LOW_SUM_W-1:ROOM_LOW_W];
      link_fraction_sum_reg    <= link_sum_next;
      link_fraction_shadow_reg <= link_sum_next_shadow;
      link_committed_reg       <= commit_pulse;
    end
  end

  // Rebuild the bucket for a read
  wire [LIMIT_W-1:0] link_depth_wide = {{(LIMIT_W - DEPTH_W) {1'b0}}, link_depth_reg};
  wire [LIMIT_W-1:0] link_room = {link_high_reg, link_low_reg} +
      {{(ROOM_HIGH_W - PENDING_W) {link_pending_reg[PENDING_W-1]}}, link_pending_reg, {ROOM_LOW_W{1'b0}}};
  wire [LIMIT_W-1:0] link_whole = link_depth_wide - link_room;
  wire [FRAC-1:0] link_fraction = link_fraction_sum[FRAC-1:0] - link_rate_reg[FRAC-1:0];
  wire [TOKEN_W-1:0] link_tokens = {link_whole[INT_W-1:0], link_fraction};

  // Register the change of the committed bytes and add it a cycle later, so
  // that their sum starts from registers. The compare below adds the change
  // that still waits.
  reg [LINK_OWED_W-1:0] link_change_reg;

  always @(posedge clk) begin
    if (!rst_n || dp_rst) begin
      link_change_reg <= {LINK_OWED_W{1'b0}};
      link_owed_reg   <= {LINK_OWED_W{1'b0}};
    end else begin
      link_change_reg <=
          (dc_valid_reg ? {{(LINK_OWED_W - LEN_W) {1'b0}}, dc_length_reg} : {LINK_OWED_W{1'b0}}) -
          (sc_valid_reg ? {{(LINK_OWED_W - LEN_W) {1'b0}}, sc_length_reg} : {LINK_OWED_W{1'b0}});
      link_owed_reg <= link_owed_reg + link_change_reg;
    end
  end

  // Compare the bucket before this cycle's refill and charge with the committed
  // bytes before this cycle's close, so that the compare needs neither sum. The
  // bucket loses at most the bytes sent, and the committed bytes the copy's
  // length, so the bit is never early, and it is late by one cycle.
  wire [LIMIT_W-1:0] spare_term0 = link_depth_wide;
  wire [LIMIT_W-1:0] spare_term1 = ~{link_high_reg, link_low_reg};
  wire [LIMIT_W-1:0] spare_term2 = ~{{(ROOM_HIGH_W - PENDING_W) {link_pending_reg[PENDING_W-1]}},
      link_pending_reg, {ROOM_LOW_W{1'b0}}};
  wire [LIMIT_W-1:0] spare_term3 = ~{{(LIMIT_W - LINK_OWED_W) {1'b0}}, link_owed_reg};
  wire [LIMIT_W-1:0] spare_term4 = ~{{(LIMIT_W - LEN_W) {1'b0}}, dc_valid_reg ? dc_length_reg : {LEN_W{1'b0}}};
  wire [LIMIT_W-1:0] spare_save0 = spare_term0 ^ spare_term1 ^ spare_term2;
  wire [LIMIT_W-1:0] spare_major0 = (spare_term0 & spare_term1) | (spare_term0 & spare_term2) |
      (spare_term1 & spare_term2);
  wire [LIMIT_W-1:0] spare_carry0 = {spare_major0[LIMIT_W-2:0], 1'b1};
  wire [LIMIT_W-1:0] spare_save1 = spare_save0 ^ spare_carry0 ^ spare_term3;
  wire [LIMIT_W-1:0] spare_major1 = (spare_save0 & spare_carry0) | (spare_save0 & spare_term3) |
      (spare_carry0 & spare_term3);
  wire [LIMIT_W-1:0] spare_carry1 = {spare_major1[LIMIT_W-2:0], 1'b1};
  wire [LIMIT_W-1:0] spare_save2 = spare_save1 ^ spare_carry1 ^ spare_term4;
  wire [LIMIT_W-1:0] spare_major2 = (spare_save1 & spare_carry1) | (spare_save1 & spare_term4) |
      (spare_carry1 & spare_term4);
  wire [LIMIT_W-1:0] spare_carry2 = {spare_major2[LIMIT_W-2:0], 1'b1};
  wire [LIMIT_W-1:0] spare_term5 = ~{
    {(LIMIT_W - LINK_OWED_W) {link_change_reg[LINK_OWED_W-1]}}, link_change_reg
  };
  wire [LIMIT_W-1:0] spare_save3 = spare_save2 ^ spare_carry2 ^ spare_term5;
  wire [LIMIT_W-1:0] spare_major3 = (spare_save2 & spare_carry2) | (spare_save2 & spare_term5) |
      (spare_carry2 & spare_term5);
  wire [LIMIT_W-1:0] link_spare = spare_save3 + {spare_major3[LIMIT_W-2:0], 1'b1} +
      {{(LIMIT_W - 1) {1'b0}}, 1'b1};

  wire unused_ok = &{1'b0, link_whole[LIMIT_W-1], spare_major0[LIMIT_W-1], spare_major1[LIMIT_W-1],
      spare_major2[LIMIT_W-1], spare_major3[LIMIT_W-1]};

  always @(posedge clk) begin
    if (!rst_n || dp_rst) begin
      link_ok_reg <= 1'b0;
    end else begin
      link_ok_reg <= link_rate_reg != {RATE_W{1'b0}} && !link_spare[LIMIT_W-1];
    end
  end

  assign sh_link_ok = link_ok_reg;

  // Beam and queue engines
  wire beam_init_done;
  wire queue_init_done;

  assign init_done = beam_init_done && queue_init_done;

  // Mark the four cycles after a commit, in which stage 5 of both bucket engines
  // holds operations that read the parameters before it
  reg [2:0] commit_tail_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      commit_tail_reg <= 3'd0;
    end else if (commit_pulse) begin
      commit_tail_reg <= 3'd4;
    end else if (commit_tail_reg != 3'd0) begin
      commit_tail_reg <= commit_tail_reg - 1'b1;
    end
  end

  wire commit_recent = commit_pulse || commit_tail_reg != 3'd0;

  mtm_shape_beams #(
      .BEAM_W(BEAM_W),
      .TIME_W(TIME_W)
  ) u_beams (
      .clk          (clk),
      .rst_n        (rst_n),
      .dp_rst       (dp_rst),
      .init_done    (beam_init_done),
      .time_now     (time_reg),
      .commit_time  (commit_time_reg),
      .bank         (bank_reg),
      .commit_pulse (commit_pulse),
      .commit_recent(commit_recent),
      .shadow_locked(shadow_locked),
      .dc_valid     (dc_valid_reg),
      .dc_beam      (dc_queue_reg[QUEUE_W-1:CLASS_W]),
      .dc_length    (dc_length_reg),
      .sc_valid     (sc_valid_reg),
      .sc_beam      (sc_beam_reg),
      .sc_length    (sc_length_reg),
      .sc_sent      (sc_sent_reg),
      .free_count   (ch_free_count),
      .host_valid   (pend_beam_reg),
      .host_ready   (beam_ready),
      .host_kind    (pend_kind_reg),
      .host_field   (pend_field_reg),
      .host_beam    (pend_index_reg[BEAM_W-1:0]),
      .host_value   (pend_value_reg),
      .host_done    (beam_done),
      .host_busy    (beam_busy),
      .host_data    (beam_data),
      .cir_ok       (sh_cir_ok),
      .pir_ok       (sh_pir_ok),
      .sync_busy    (beam_sync_busy)
  );

  mtm_shape_queues #(
      .QUEUE_W(QUEUE_W),
      .BEAM_W (BEAM_W),
      .TIME_W (TIME_W)
  ) u_queues (
      .clk          (clk),
      .rst_n        (rst_n),
      .dp_rst       (dp_rst),
      .init_done    (queue_init_done),
      .time_now     (time_reg),
      .commit_time  (commit_time_reg),
      .bank         (bank_reg),
      .commit_pulse (commit_pulse),
      .commit_recent(commit_recent),
      .shadow_locked(shadow_locked),
      .dc_valid     (dc_valid_reg),
      .dc_queue     (dc_queue_reg),
      .dc_length    (dc_length_reg),
      .host_valid   (pend_queue_reg),
      .host_ready   (queue_ready),
      .host_kind    (pend_kind_reg),
      .host_field   (pend_field_reg[0]),
      .host_queue   (pend_index_reg),
      .host_value   (pend_value_reg),
      .host_done    (queue_done),
      .host_busy    (queue_busy),
      .host_data    (queue_data),
      .queue_ok     (sh_queue_ok),
      .sync_busy    (queue_sync_busy)
  );

  // Answer from a register: in the next cycle for errors and the link, and
  // in the cycle after the engine's answer otherwise, because the engine's
  // data comes straight from a RAM
  reg [TOKEN_W-1:0] link_read;

  always @(*) begin
    case (host_req_field)
      `MTM_FLD_SHL_RATE:  link_read = {{(TOKEN_W - RATE_W) {1'b0}}, link_shadow_rate_reg};
      `MTM_FLD_SHL_DEPTH: link_read = {{(TOKEN_W - DEPTH_W) {1'b0}}, link_shadow_depth_reg};
      default:            link_read = link_tokens;
    endcase
  end

  wire quick = take && !to_engine;
  wire [RC_W-1:0] quick_code = (link_access && !other_tokens && link_locked) ? `MTM_RC_BUSY :
      request_code;
  wire [TOKEN_W-1:0] quick_data = (link_access && op_read) ? link_read : {TOKEN_W{1'b0}};
  wire engine_busy = (beam_done && beam_busy) || (queue_done && queue_busy);
  wire [RC_W-1:0] engine_code = engine_busy ? `MTM_RC_BUSY : `MTM_RC_OK;
  wire [TOKEN_W-1:0] engine_data = engine_busy ? {TOKEN_W{1'b0}} :
      beam_done ? beam_data : queue_data;

  reg rsp_valid_reg;
  reg [RC_W-1:0] rsp_code_reg;
  reg [TOKEN_W-1:0] rsp_data_reg;

  assign answer_pending = beam_done || queue_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_reg <= 1'b0;
    end else begin
      rsp_valid_reg <= quick || answer_pending;
    end
  end

  always @(posedge clk) begin
    rsp_code_reg <= quick ? quick_code : engine_code;
    rsp_data_reg <= quick ? quick_data : engine_data;
  end

  assign host_rsp_valid = rsp_valid_reg;
  assign host_rsp_code  = rsp_code_reg;
  assign host_rsp_data  = {{(64 - TOKEN_W) {rsp_data_reg[TOKEN_W-1]}}, rsp_data_reg};

endmodule
