// Malaga-TM header queue and RFC 2698 policers

`include "mtm_defs.vh"

module mtm_intake_policer #(
    parameter QUEUE_W   = `MTM_QUEUE_W,
    parameter BEAM_W    = `MTM_BEAM_W,
    parameter POLICER_W = `MTM_POLICER_W,
    parameter GROUP_W   = `MTM_GROUP_W
) (
    input  wire clk,
    input  wire rst_n,
    input  wire dp_rst,
    output wire init_done,

    input  wire                    push_valid,
    output wire                    push_space,
    input  wire [     QUEUE_W-1:0] push_queue,
    input  wire [      BEAM_W-1:0] push_beam,
    input  wire                    push_mcast,
    input  wire [     GROUP_W-1:0] push_group,
    input  wire [`MTM_COLOR_W-1:0] push_color,
    input  wire [  `MTM_LEN_W-1:0] push_length,
    input  wire [             3:0] push_ip_version,
    input  wire [             1:0] push_ecn,
    input  wire                    push_police,
    input  wire [   POLICER_W-1:0] push_policer,

    output wire                    hdr_valid,
    input  wire                    hdr_ready,
    output wire [     QUEUE_W-1:0] hdr_queue,
    output wire [      BEAM_W-1:0] hdr_beam,
    output wire                    hdr_mcast,
    output wire [     GROUP_W-1:0] hdr_group,
    output wire [`MTM_COLOR_W-1:0] hdr_color,
    output wire [  `MTM_LEN_W-1:0] hdr_length,
    output wire                    hdr_policed,
    output wire [             3:0] hdr_ip_version,
    output wire [             1:0] hdr_ecn,

    input  wire                    host_req_valid,
    output wire                    host_req_ready,
    input  wire [`MTM_TABLE_W-1:0] host_req_table,
    input  wire [   `MTM_OP_W-1:0] host_req_op,
    input  wire [`MTM_FIELD_W-1:0] host_req_field,
    input  wire [            15:0] host_req_index,
    input  wire [            63:0] host_req_data,
    output wire                    host_rsp_valid,
    output wire [   `MTM_RC_W-1:0] host_rsp_code,
    output wire [            63:0] host_rsp_data,

    output wire                    ev_valid,
    output wire [   `MTM_EV_W-1:0] ev_kind,
    output wire [ `MTM_DROP_W-1:0] ev_reason,
    output wire [     QUEUE_W-1:0] ev_queue,
    output wire [`MTM_COLOR_W-1:0] ev_color,
    output wire [  `MTM_LEN_W-1:0] ev_length
);

  localparam NUM_POLICERS = 1 << POLICER_W;
  localparam LEN_W = `MTM_LEN_W;
  localparam COLOR_W = `MTM_COLOR_W;
  localparam RC_W = `MTM_RC_W;

  // Policer word: tokens, refill time and parameters
  localparam RATE_W = `MTM_RATE_W;
  localparam DEPTH_W = `MTM_DEPTH_W;
  localparam FRAC_W = `MTM_RATE_FRAC;
  localparam TOKEN_W = DEPTH_W + FRAC_W;
  localparam TIME_W = 14;
  localparam MODE_W = 2;

  localparam TC_LSB = 0;
  localparam TP_LSB = TC_LSB + TOKEN_W;
  localparam TIME_LSB = TP_LSB + TOKEN_W;
  localparam CIR_LSB = TIME_LSB + TIME_W;
  localparam PIR_LSB = CIR_LSB + RATE_W;
  localparam CBS_LSB = PIR_LSB + RATE_W;
  localparam PBS_LSB = CBS_LSB + DEPTH_W;
  localparam MODE_LSB = PBS_LSB + DEPTH_W;
  localparam WORD_W = MODE_LSB + MODE_W;
  localparam STATE_W = CIR_LSB;

  localparam [RATE_W-1:0] RESET_RATE = {RATE_W{1'b1}};
  localparam [DEPTH_W-1:0] RESET_DEPTH = 24'd16384;
  localparam [TOKEN_W-1:0] RESET_TOKENS = {RESET_DEPTH, {FRAC_W{1'b0}}};

  // Header queue
  localparam HQ_DEPTH = 4;
  localparam HQ_PTR_W = 2;

  // Operations of the engine
  localparam OP_W = 2;
  localparam [OP_W-1:0] OP_PACKET = 2'd0;
  localparam [OP_W-1:0] OP_SWEEP = 2'd1;
  localparam [OP_W-1:0] OP_HOST = 2'd2;

  // Refill arithmetic: the product in eight parts, its fraction with three carry
  // bits, and the whole part of a refilled bucket with room to pass the depth
  localparam TIME_PARTS = 2;
  localparam RATE_PARTS = 4;
  localparam PARTS = TIME_PARTS * RATE_PARTS;
  localparam PART_TIME_W = TIME_W / TIME_PARTS;
  localparam PART_RATE_W = RATE_W / RATE_PARTS;
  localparam PART_W = PART_TIME_W + PART_RATE_W;
  localparam PROD_W = TIME_W + RATE_W;
  localparam LOW_W = FRAC_W + 3;
  localparam HIGH_W = PROD_W - FRAC_W;
  localparam INT_W = DEPTH_W + 1;
  localparam SHORT_W = HIGH_W + 1;

  // Slot phases, named after the RAM access of each
  localparam PHASE_W = 2;
  localparam [PHASE_W-1:0] PHASE_READ = 2'd0;
  localparam [PHASE_W-1:0] PHASE_LOAD = 2'd1;
  localparam [PHASE_W-1:0] PHASE_WRITE = 2'd2;

  localparam [POLICER_W-1:0] LAST_POLICER = NUM_POLICERS - 1;

  wire local_rst_n = rst_n && !dp_rst;

  // Free-running policer time
  reg [TIME_W-1:0] now_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      now_reg <= {TIME_W{1'b0}};
    end else begin
      now_reg <= now_reg + 1'b1;
    end
  end

  // Header queue storage
  reg [QUEUE_W-1:0] hq_queue[0:HQ_DEPTH-1];
  reg [BEAM_W-1:0] hq_beam[0:HQ_DEPTH-1];
  reg hq_mcast[0:HQ_DEPTH-1];
  reg [GROUP_W-1:0] hq_group[0:HQ_DEPTH-1];
  reg [COLOR_W-1:0] hq_color[0:HQ_DEPTH-1];
  reg [LEN_W-1:0] hq_length[0:HQ_DEPTH-1];
  reg [3:0] hq_ip_version[0:HQ_DEPTH-1];
  reg [1:0] hq_ecn[0:HQ_DEPTH-1];
  reg [POLICER_W-1:0] hq_policer[0:HQ_DEPTH-1];
  reg [TIME_W-1:0] hq_stamp[0:HQ_DEPTH-1];
  reg hq_drop[0:HQ_DEPTH-1];
  reg [HQ_DEPTH-1:0] hq_valid_reg;
  reg [HQ_DEPTH-1:0] hq_done_reg;
  reg [HQ_DEPTH-1:0] hq_issued_reg;
  reg [HQ_PTR_W-1:0] wr_ptr_reg;
  reg [HQ_PTR_W-1:0] rd_ptr_reg;
  reg [HQ_PTR_W-1:0] police_ptr_reg;

  // Engine state
  reg init_busy_reg;
  reg [POLICER_W-1:0] init_index_reg;
  reg [PHASE_W-1:0] phase_reg;
  reg [POLICER_W-1:0] sweep_index_reg;
  reg host_turn_reg;

  // Operations in their first, second and third slot
  reg first_valid_reg;
  reg [OP_W-1:0] first_kind_reg;
  reg first_packet_reg;
  reg [HQ_PTR_W-1:0] first_entry_reg;
  reg [POLICER_W-1:0] first_index_reg;
  reg [TIME_W-1:0] first_time_reg;
  reg first_after_last_reg;
  reg first_after_second_reg;
  reg first_write_ahead_reg;

  reg second_valid_reg;
  reg [OP_W-1:0] second_kind_reg;
  reg second_packet_reg;
  reg [HQ_PTR_W-1:0] second_entry_reg;
  reg [POLICER_W-1:0] second_index_reg;
  reg [TIME_W-1:0] second_time_reg;
  reg second_after_last_reg;

  reg third_valid_reg;
  reg [OP_W-1:0] third_kind_reg;
  reg third_packet_reg;
  reg [HQ_PTR_W-1:0] third_entry_reg;
  reg [POLICER_W-1:0] third_index_reg;
  reg [TIME_W-1:0] third_time_reg;

  // Word as read
  reg [TIME_W-1:0] word_time_reg;
  reg [TOKEN_W-1:0] word_tc_reg;
  reg [TOKEN_W-1:0] word_tp_reg;
  reg [RATE_W-1:0] cir_reg;
  reg [RATE_W-1:0] pir_reg;
  reg [DEPTH_W-1:0] word_cbs_reg;
  reg [DEPTH_W-1:0] word_pbs_reg;
  reg [MODE_W-1:0] word_mode_reg;

  // Parameters from the product on
  reg [DEPTH_W-1:0] cbs_reg;
  reg [DEPTH_W-1:0] pbs_reg;
  reg [MODE_W-1:0] mode_reg;
  reg [2*DEPTH_W-1:0] depth_rest_reg;
  reg [1:0] depth_fits_reg;
  reg [LEN_W-1:0] length_reg;
  reg [COLOR_W-1:0] given_color_reg;

  // Elapsed time and the buckets to refill
  reg [TIME_W-1:0] elapsed_reg;
  reg [TOKEN_W-1:0] base_tc_reg;
  reg [TOKEN_W-1:0] base_tp_reg;

  // Buckets after the decision
  reg [TOKEN_W-1:0] res_tc_reg;
  reg [TOKEN_W-1:0] res_tp_reg;

  // Host request
  reg host_busy_reg;
  reg host_init_reply_reg;
  reg [RC_W-1:0] host_code_reg;
  reg host_write_reg;
  reg [2:0] host_field_reg;
  reg [DEPTH_W-1:0] host_value_reg;

  wire [WORD_W-1:0] ram_rdata;

  // Accept headers
  wire push = push_valid && !hq_valid_reg[wr_ptr_reg];
  assign push_space = !hq_valid_reg[wr_ptr_reg];

  // Hand headers to admit in order once they are decided
  assign hdr_valid = hq_valid_reg[rd_ptr_reg] && hq_done_reg[rd_ptr_reg];
  wire pop = hdr_valid && hdr_ready;

  assign hdr_queue      = hq_queue[rd_ptr_reg];
  assign hdr_beam       = hq_beam[rd_ptr_reg];
  assign hdr_mcast      = hq_mcast[rd_ptr_reg];
  assign hdr_group      = hq_group[rd_ptr_reg];
  assign hdr_color      = hq_color[rd_ptr_reg];
  assign hdr_length     = hq_length[rd_ptr_reg];
  assign hdr_policed    = hq_drop[rd_ptr_reg];
  assign hdr_ip_version = hq_ip_version[rd_ptr_reg];
  assign hdr_ecn        = hq_ecn[rd_ptr_reg];

  // Find work for the slot. The policer pointer skips done entries, so in a full
  // queue of held headers it comes round to an entry still in flight, which must not
  // be issued again.
  wire slot_start = !init_busy_reg && (phase_reg == PHASE_READ);
  wire police_waiting = hq_valid_reg[police_ptr_reg] && !hq_done_reg[police_ptr_reg] &&
      !hq_issued_reg[police_ptr_reg];
  wire police_skip = hq_valid_reg[police_ptr_reg] && hq_done_reg[police_ptr_reg];
  wire packet_pending = |(hq_valid_reg & ~hq_done_reg & ~hq_issued_reg);
  wire host_wants = host_req_valid && !host_busy_reg && !host_init_reply_reg;

  // Packets come first. Nothing else starts while a packet waits, because the
  // refill time of every operation must not pass the arrival time of a packet
  // that is still to be policed.
  wire issue_packet = slot_start && police_waiting;
  wire issue_other = slot_start && !packet_pending;
  wire issue_host = issue_other && host_wants && host_turn_reg;
  wire issue_sweep = issue_other && !issue_host;
  wire issue = issue_packet || issue_other;

  wire [POLICER_W-1:0] issue_index = issue_packet ? hq_policer[police_ptr_reg] :
      issue_host ? host_req_index[POLICER_W-1:0] : sweep_index_reg;
  wire [TIME_W-1:0] issue_time = issue_packet ? hq_stamp[police_ptr_reg] : now_reg;
  wire [OP_W-1:0] issue_kind = issue_packet ? OP_PACKET : issue_host ? OP_HOST : OP_SWEEP;

  // Run the slot phases and the sweep
  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg       <= PHASE_READ;
      sweep_index_reg <= {POLICER_W{1'b0}};
      host_turn_reg   <= 1'b0;
    end else if (!init_busy_reg) begin
      phase_reg <= (phase_reg == PHASE_WRITE) ? PHASE_READ : phase_reg + 1'b1;
      if (issue_sweep) begin
        sweep_index_reg <= sweep_index_reg + 1'b1;
        host_turn_reg   <= 1'b1;
      end
      if (issue_host) begin
        host_turn_reg <= 1'b0;
      end
    end
  end

  // Initialize every policer after reset
  always @(posedge clk) begin
    if (!rst_n) begin
      init_busy_reg  <= 1'b1;
      init_index_reg <= {POLICER_W{1'b0}};
    end else if (init_busy_reg) begin
      init_index_reg <= init_index_reg + 1'b1;
      if (init_index_reg == LAST_POLICER) begin
        init_busy_reg <= 1'b0;
      end
    end
  end

  assign init_done = !init_busy_reg;

  // Move operations down the pipeline, one slot at a time
  always @(posedge clk) begin
    if (!rst_n) begin
      first_valid_reg  <= 1'b0;
      second_valid_reg <= 1'b0;
      third_valid_reg  <= 1'b0;
    end else if (slot_start) begin
      first_valid_reg  <= issue;
      second_valid_reg <= first_valid_reg;
      third_valid_reg  <= second_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (!local_rst_n) begin
      first_packet_reg  <= 1'b0;
      second_packet_reg <= 1'b0;
      third_packet_reg  <= 1'b0;
    end else if (slot_start) begin
      first_packet_reg  <= issue_packet;
      second_packet_reg <= first_packet_reg;
      third_packet_reg  <= second_packet_reg;
    end
  end

  // The two operations before this one have not written their words yet, so note
  // which of them works on the same policer and whether one is a host write
  wire same_as_last = first_valid_reg && (first_index_reg == issue_index);
  wire same_as_second = second_valid_reg && (second_index_reg == issue_index);
  wire host_write_ahead = host_write_reg &&
      ((same_as_last && first_kind_reg == OP_HOST) ||
       (same_as_second && second_kind_reg == OP_HOST));

  always @(posedge clk) begin
    if (slot_start) begin
      first_kind_reg         <= issue_kind;
      first_entry_reg        <= police_ptr_reg;
      first_index_reg        <= issue_index;
      first_time_reg         <= issue_time;
      first_after_last_reg   <= same_as_last;
      first_after_second_reg <= same_as_second;
      first_write_ahead_reg  <= host_write_ahead;
      second_kind_reg        <= first_kind_reg;
      second_entry_reg       <= first_entry_reg;
      second_index_reg       <= first_index_reg;
      second_time_reg        <= first_time_reg;
      second_after_last_reg  <= first_after_last_reg;
      third_kind_reg         <= second_kind_reg;
      third_entry_reg        <= second_entry_reg;
      third_index_reg        <= second_index_reg;
      third_time_reg         <= second_time_reg;
    end
  end

  // Decode a host request as it is taken
  wire table_ok = (host_req_table == `MTM_TBL_POLICER);
  wire op_read = (host_req_op == `MTM_OP_READ);
  wire op_write = (host_req_op == `MTM_OP_WRITE);
  wire field_known = (host_req_field <= `MTM_FLD_PO_TP);
  wire field_writable = (host_req_field <= `MTM_FLD_PO_MODE);
  wire index_ok = (host_req_index < NUM_POLICERS);

  reg [RC_W-1:0] host_code;

  always @(*) begin
    if (!table_ok) begin
      host_code = `MTM_RC_BAD_TABLE;
    end else if (!op_read && !op_write) begin
      host_code = `MTM_RC_BAD_OP;
    end else if (!field_known || (op_write && !field_writable)) begin
      host_code = `MTM_RC_BAD_FIELD;
    end else if (!index_ok) begin
      host_code = `MTM_RC_BAD_INDEX;
    end else begin
      host_code = `MTM_RC_OK;
    end
  end

  wire init_reply = rst_n && init_busy_reg && !host_busy_reg && !host_init_reply_reg;
  assign host_req_ready = issue_host || init_reply;

  wire host_answer = third_valid_reg && (third_kind_reg == OP_HOST) && (phase_reg == PHASE_WRITE);

  always @(posedge clk) begin
    if (!rst_n) begin
      host_busy_reg       <= 1'b0;
      host_init_reply_reg <= 1'b0;
    end else begin
      host_init_reply_reg <= host_req_valid && init_reply;
      if (issue_host) begin
        host_busy_reg <= 1'b1;
      end else if (host_answer) begin
        host_busy_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (issue_host) begin
      host_code_reg  <= host_code;
      host_write_reg <= op_write && (host_code == `MTM_RC_OK);
      host_field_reg <= host_req_field[2:0];
      host_value_reg <= host_req_data[DEPTH_W-1:0];
    end
  end

  // Write a host value into its field of a policer word
  function [WORD_W-1:0] set_field;
    input [WORD_W-1:0] word;
    input [2:0] field;
    input [DEPTH_W-1:0] value;
    begin
      set_field = word;
      case ({{(`MTM_FIELD_W - 3) {1'b0}}, field})
        `MTM_FLD_PO_CIR:  set_field[CIR_LSB+:RATE_W] = value[RATE_W-1:0];
        `MTM_FLD_PO_PIR:  set_field[PIR_LSB+:RATE_W] = value[RATE_W-1:0];
        `MTM_FLD_PO_CBS:  set_field[CBS_LSB+:DEPTH_W] = value;
        `MTM_FLD_PO_PBS:  set_field[PBS_LSB+:DEPTH_W] = value;
        `MTM_FLD_PO_MODE: set_field[MODE_LSB+:MODE_W] = value[MODE_W-1:0];
        default:          set_field = word;
      endcase
    end
  endfunction

  // Register the word as it leaves the RAM, with the field of a host write that
  // is still on its way. The macro output comes late in the cycle, so nothing else
  // is done with it here.
  wire [WORD_W-1:0] read_word = first_write_ahead_reg ?
      set_field(ram_rdata, host_field_reg, host_value_reg) : ram_rdata;

  wire load_word = (phase_reg == PHASE_LOAD) && first_valid_reg;

  always @(posedge clk) begin
    if (load_word) begin
      word_time_reg <= read_word[TIME_LSB+:TIME_W];
      word_tc_reg   <= read_word[TC_LSB+:TOKEN_W];
      word_tp_reg   <= read_word[TP_LSB+:TOKEN_W];
      cir_reg       <= read_word[CIR_LSB+:RATE_W];
      pir_reg       <= read_word[PIR_LSB+:RATE_W];
      word_cbs_reg  <= read_word[CBS_LSB+:DEPTH_W];
      word_pbs_reg  <= read_word[PBS_LSB+:DEPTH_W];
      word_mode_reg <= read_word[MODE_LSB+:MODE_W];
    end
  end

  // Find the elapsed time and the buckets to refill. The time and the buckets of
  // either of the two operations before on the same policer replace those read.
  // The buckets of the last one are decided two cycles later, and go straight
  // from that decision into the base registers.
  wire start_refill = (phase_reg == PHASE_WRITE) && first_valid_reg;
  wire take_last_result = (phase_reg == PHASE_LOAD) && second_valid_reg && second_after_last_reg;
  wire [TIME_W-1:0] last_time = first_after_last_reg ? second_time_reg :
      first_after_second_reg ? third_time_reg : word_time_reg;
  wire [TOKEN_W-1:0] next_tc;
  wire [TOKEN_W-1:0] next_tp;

  always @(posedge clk) begin
    if (start_refill) begin
      elapsed_reg <= first_time_reg - last_time;
      base_tc_reg <= first_after_second_reg ? res_tc_reg : word_tc_reg;
      base_tp_reg <= first_after_second_reg ? res_tp_reg : word_tp_reg;
    end else if (take_last_result) begin
      base_tc_reg <= next_tc;
      base_tp_reg <= next_tp;
    end
  end

  // Keep the depths and the mode for the decision, and charge the length to each
  // depth. The length is taken from the header queue here, because synthesis
  // otherwise shares its negation with the sum of the product parts and makes this
  // difference wait for that sum.
  wire keep_params = (phase_reg == PHASE_LOAD) && second_valid_reg;
  wire [INT_W:0] packet_length = {{(INT_W + 1 - LEN_W) {1'b0}}, hq_length[second_entry_reg]};
  wire [INT_W:0] cbs_rest = {2'b00, word_cbs_reg} - packet_length;
  wire [INT_W:0] pbs_rest = {2'b00, word_pbs_reg} - packet_length;

  always @(posedge clk) begin
    if (keep_params) begin
      cbs_reg        <= word_cbs_reg;
      pbs_reg        <= word_pbs_reg;
      mode_reg       <= word_mode_reg;
      depth_rest_reg <= {pbs_rest[DEPTH_W-1:0], cbs_rest[DEPTH_W-1:0]};
      depth_fits_reg <= {!pbs_rest[INT_W], !cbs_rest[INT_W]};
    end
  end

  // Take the length and the given color of a packet from its header
  always @(posedge clk) begin
    if (slot_start && first_valid_reg) begin
      length_reg <= hq_length[first_entry_reg];
    end
    if (slot_start && second_valid_reg) begin
      given_color_reg <= mode_reg[`MTM_PO_MODE_AWARE] ?
          hq_color[second_entry_reg] : `MTM_COLOR_GREEN;
    end
  end

  // Refill and test both buckets, committed (0) and peak (1), over four cycles
  wire multiply = slot_start && first_valid_reg;
  wire sum_parts = (phase_reg == PHASE_LOAD) && second_valid_reg;
  wire refill = (phase_reg == PHASE_WRITE) && second_valid_reg;
  wire compare = slot_start && second_valid_reg;

  wire [2*RATE_W-1:0] rates = {pir_reg, cir_reg};
  wire [2*TOKEN_W-1:0] base_tokens = {base_tp_reg, base_tc_reg};
  wire [2*DEPTH_W-1:0] depths = {pbs_reg, cbs_reg};
  wire [1:0] bucket_fits;
  wire [2*TOKEN_W-1:0] capped_tokens;
  wire [2*TOKEN_W-1:0] paid_tokens;

  genvar bucket;
  generate
    for (bucket = 0; bucket < 2; bucket = bucket + 1) begin : g_bucket
      wire [RATE_W-1:0] rate = rates[bucket*RATE_W+:RATE_W];
      wire [DEPTH_W-1:0] depth = depths[bucket*DEPTH_W+:DEPTH_W];

      // Multiply in eight parts, each of half the elapsed time by a quarter of the
      // rate, so that no part needs a long carry
      reg [PARTS*PART_W-1:0] parts_reg;

      genvar part;
      for (part = 0; part < PARTS; part = part + 1) begin : g_part
        localparam TIME_LSB_OF_PART = (part / RATE_PARTS) * PART_TIME_W;
        localparam RATE_LSB_OF_PART = (part % RATE_PARTS) * PART_RATE_W;

        always @(posedge clk) begin
          if (multiply) begin
            parts_reg[part*PART_W+:PART_W] <= elapsed_reg[TIME_LSB_OF_PART+:PART_TIME_W] *
                rate[RATE_LSB_OF_PART+:PART_RATE_W];
          end
        end
      end

      // Add the parts into a fraction with its carries and a whole part. The whole
      // part less the packet length is summed apart from the parts, so that it
      // does not wait for the carries of the whole part.
      reg [LOW_W-1:0] low_sum;
      reg [HIGH_W-1:0] high_sum;
      reg [SHORT_W-1:0] short_sum;
      reg [PROD_W-1:0] placed;
      integer index;

      always @(*) begin
        low_sum   = {LOW_W{1'b0}};
        high_sum  = {HIGH_W{1'b0}};
        short_sum = -{{(SHORT_W - LEN_W) {1'b0}}, length_reg};
        for (index = 0; index < PARTS; index = index + 1) begin
          placed = {{(PROD_W - PART_W) {1'b0}}, parts_reg[index*PART_W+:PART_W]} <<
              ((index / RATE_PARTS) * PART_TIME_W + (index % RATE_PARTS) * PART_RATE_W);
          low_sum = low_sum + {{(LOW_W - FRAC_W) {1'b0}}, placed[FRAC_W-1:0]};
          high_sum = high_sum + placed[PROD_W-1:FRAC_W];
          short_sum = short_sum + {1'b0, placed[PROD_W-1:FRAC_W]};
        end
      end

      reg [  LOW_W-1:0] product_low_reg;
      reg [ HIGH_W-1:0] product_high_reg;
      reg [SHORT_W-1:0] product_short_reg;

      always @(posedge clk) begin
        if (sum_parts) begin
          product_low_reg   <= low_sum;
          product_high_reg  <= high_sum;
          product_short_reg <= short_sum;
        end
      end

      // Add the product to the bucket. The carry out of the fraction goes into the
      // whole part a cycle later.
      wire [TOKEN_W-1:0] base = base_tokens[bucket*TOKEN_W+:TOKEN_W];

      reg [FRAC_W-1:0] fraction_reg;
      reg fraction_carry_reg;
      reg [INT_W-1:0] partial_whole_reg;
      reg [INT_W:0] partial_rest_reg;
      reg [DEPTH_W-1:0] depth_less_reg;

      wire [INT_W-1:0] low_carries = {
        {(INT_W - LOW_W + FRAC_W) {1'b0}}, product_low_reg[LOW_W-1:FRAC_W]
      };

      always @(posedge clk) begin
        if (refill) begin
          {fraction_carry_reg, fraction_reg} <= {1'b0, base[FRAC_W-1:0]} +
              {1'b0, product_low_reg[FRAC_W-1:0]};
          partial_whole_reg <= {1'b0, base[TOKEN_W-1:FRAC_W]} +
              {{(INT_W - HIGH_W) {1'b0}}, product_high_reg} + low_carries;
          partial_rest_reg <= {2'b00, base[TOKEN_W-1:FRAC_W]} +
              {{(INT_W + 1 - SHORT_W) {product_short_reg[SHORT_W-1]}}, product_short_reg} +
              {1'b0, low_carries};
          depth_less_reg <= depth - 1'b1;
        end
      end

      // Add the carry of the fraction, and compare with the depth and the packet
      // length. A whole part one below the depth is full when the carry is set.
      reg [DEPTH_W-1:0] whole_reg;
      reg [DEPTH_W-1:0] rest_reg;
      reg full_reg;
      reg fits_reg;

      always @(posedge clk) begin
        if (compare) begin
          whole_reg <= partial_whole_reg[DEPTH_W-1:0] + fraction_carry_reg;
          rest_reg <= partial_rest_reg[DEPTH_W-1:0] + fraction_carry_reg;
          full_reg <= (partial_whole_reg >= {1'b0, depth}) ||
              (fraction_carry_reg && (partial_whole_reg == {1'b0, depth_less_reg}));
          fits_reg <= !partial_rest_reg[INT_W] ||
              (fraction_carry_reg && (partial_rest_reg == {(INT_W + 1) {1'b1}}));
        end
      end

      // Cap at the depth, and charge the length from the capped bucket
      assign bucket_fits[bucket] = full_reg ? depth_fits_reg[bucket] : fits_reg;
      assign capped_tokens[bucket*TOKEN_W+:TOKEN_W] = full_reg ?
          {depth, {FRAC_W{1'b0}}} : {whole_reg, fraction_reg};
      assign paid_tokens[bucket*TOKEN_W+:TOKEN_W] = full_reg ?
          {depth_rest_reg[bucket*DEPTH_W+:DEPTH_W], {FRAC_W{1'b0}}} : {rest_reg, fraction_reg};
    end
  endgenerate

  // Choose the color and charge the buckets
  wire fits_tc = bucket_fits[0];
  wire fits_tp = bucket_fits[1];

  wire red = (given_color_reg == `MTM_COLOR_RED) || !fits_tp;
  wire yellow = !red && ((given_color_reg == `MTM_COLOR_YELLOW) || !fits_tc);
  wire green = !red && !yellow;
  wire [COLOR_W-1:0] result_color = red ? `MTM_COLOR_RED :
      yellow ? `MTM_COLOR_YELLOW : `MTM_COLOR_GREEN;
  wire result_drop = red && mode_reg[`MTM_PO_MODE_DROP_RED];

  wire charge_tc = third_packet_reg && green;
  wire charge_tp = third_packet_reg && !red;
  assign next_tc = charge_tc ? paid_tokens[0+:TOKEN_W] : capped_tokens[0+:TOKEN_W];
  assign next_tp = charge_tp ? paid_tokens[TOKEN_W+:TOKEN_W] : capped_tokens[TOKEN_W+:TOKEN_W];

  wire decide = (phase_reg == PHASE_LOAD) && third_valid_reg;

  always @(posedge clk) begin
    if (decide) begin
      res_tc_reg <= next_tc;
      res_tp_reg <= next_tp;
    end
  end

  // Keep the parameter that a host read asked for, because later operations load
  // the word registers before the answer
  reg [DEPTH_W-1:0] host_param_reg;

  always @(posedge clk) begin
    if (start_refill && first_kind_reg == OP_HOST) begin
      case ({{(`MTM_FIELD_W - 3) {1'b0}}, host_field_reg})
        `MTM_FLD_PO_CIR: host_param_reg <= cir_reg;
        `MTM_FLD_PO_PIR: host_param_reg <= pir_reg;
        `MTM_FLD_PO_CBS: host_param_reg <= word_cbs_reg;
        `MTM_FLD_PO_PBS: host_param_reg <= word_pbs_reg;
        default:         host_param_reg <= {{(DEPTH_W - MODE_W) {1'b0}}, word_mode_reg};
      endcase
    end
  end

  // Keep the header queue
  always @(posedge clk) begin
    if (!local_rst_n) begin
      hq_valid_reg   <= {HQ_DEPTH{1'b0}};
      hq_done_reg    <= {HQ_DEPTH{1'b0}};
      hq_issued_reg  <= {HQ_DEPTH{1'b0}};
      wr_ptr_reg     <= {HQ_PTR_W{1'b0}};
      rd_ptr_reg     <= {HQ_PTR_W{1'b0}};
      police_ptr_reg <= {HQ_PTR_W{1'b0}};
    end else begin
      if (push) begin
        hq_valid_reg[wr_ptr_reg]  <= 1'b1;
        hq_done_reg[wr_ptr_reg]   <= !push_police;
        hq_issued_reg[wr_ptr_reg] <= 1'b0;
        wr_ptr_reg                <= wr_ptr_reg + 1'b1;
      end
      if (issue_packet) begin
        hq_issued_reg[police_ptr_reg] <= 1'b1;
      end
      if (issue_packet || police_skip) begin
        police_ptr_reg <= police_ptr_reg + 1'b1;
      end
      if (decide && third_packet_reg) begin
        hq_done_reg[third_entry_reg] <= 1'b1;
      end
      if (pop) begin
        hq_valid_reg[rd_ptr_reg]  <= 1'b0;
        hq_done_reg[rd_ptr_reg]   <= 1'b0;
        hq_issued_reg[rd_ptr_reg] <= 1'b0;
        rd_ptr_reg                <= rd_ptr_reg + 1'b1;
      end
    end
  end

  genvar slot;
  generate
    for (slot = 0; slot < HQ_DEPTH; slot = slot + 1) begin : g_slot
      localparam [HQ_PTR_W-1:0] SLOT_PTR = slot;

      always @(posedge clk) begin
        if (push && wr_ptr_reg == SLOT_PTR) begin
          hq_queue[slot]      <= push_queue;
          hq_beam[slot]       <= push_beam;
          hq_mcast[slot]      <= push_mcast;
          hq_group[slot]      <= push_group;
          hq_color[slot]      <= push_color;
          hq_length[slot]     <= push_length;
          hq_ip_version[slot] <= push_ip_version;
          hq_ecn[slot]        <= push_ecn;
          hq_policer[slot]    <= push_policer;
          hq_stamp[slot]      <= now_reg;
          hq_drop[slot]       <= 1'b0;
        end else if (decide && third_packet_reg && third_entry_reg == SLOT_PTR) begin
          hq_color[slot] <= result_color;
          hq_drop[slot]  <= result_drop;
        end
      end
    end
  endgenerate

  // Drive the policer RAM: reads at the slot start, writes two cycles later
  wire ram_write = third_valid_reg && (phase_reg == PHASE_WRITE);
  wire host_field_write = (third_kind_reg == OP_HOST) && host_write_reg;

  reg [WORD_W-1:0] write_mask;

  always @(*) begin
    write_mask = {{(WORD_W - STATE_W) {1'b0}}, {STATE_W{1'b1}}};
    if (host_field_write) begin
      write_mask = set_field(write_mask, host_field_reg, {DEPTH_W{1'b1}});
    end
  end

  wire [WORD_W-1:0] state_word = {
    {(WORD_W - STATE_W) {1'b0}}, third_time_reg, res_tp_reg, res_tc_reg
  };
  wire [WORD_W-1:0] write_word = set_field(state_word, host_field_reg, host_value_reg);
  wire [WORD_W-1:0] init_word = {
    {MODE_W{1'b0}},
    RESET_DEPTH,
    RESET_DEPTH,
    RESET_RATE,
    RESET_RATE,
    now_reg,
    RESET_TOKENS,
    RESET_TOKENS
  };

  wire ram_en = init_busy_reg || (slot_start && issue) || ram_write;
  wire ram_we = init_busy_reg || ram_write;
  wire [POLICER_W-1:0] ram_addr = init_busy_reg ? init_index_reg :
      ram_write ? third_index_reg : issue_index;
  wire [WORD_W-1:0] ram_wdata = init_busy_reg ? init_word : write_word;
  wire [WORD_W-1:0] ram_wmask = init_busy_reg ? {WORD_W{1'b1}} : write_mask;

  mtm_ram_sp #(
      .DEPTH(NUM_POLICERS),
      .WIDTH(WORD_W)
  ) u_policers (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .wmask(ram_wmask),
      .rdata(ram_rdata)
  );

  // Answer the host in the write cycle
  reg [63:0] host_data;

  always @(*) begin
    host_data = 64'd0;
    if (!host_write_reg) begin
      case ({{(`MTM_FIELD_W - 3) {1'b0}}, host_field_reg})
        `MTM_FLD_PO_TC: host_data[TOKEN_W-1:0] = res_tc_reg;
        `MTM_FLD_PO_TP: host_data[TOKEN_W-1:0] = res_tp_reg;
        default:        host_data[DEPTH_W-1:0] = host_param_reg;
      endcase
    end
  end

  assign host_rsp_valid = host_answer || host_init_reply_reg;
  assign host_rsp_code  = host_init_reply_reg ? `MTM_RC_BUSY : host_code_reg;
  assign host_rsp_data  = (host_init_reply_reg || host_code_reg != `MTM_RC_OK) ? 64'd0 : host_data;

  // Report policed drops as their headers leave
  reg ev_valid_reg;
  reg [QUEUE_W-1:0] ev_queue_reg;
  reg [LEN_W-1:0] ev_length_reg;

  always @(posedge clk) begin
    if (!local_rst_n) begin
      ev_valid_reg <= 1'b0;
    end else begin
      ev_valid_reg <= pop && hdr_policed;
    end
  end

  always @(posedge clk) begin
    if (pop) begin
      ev_queue_reg  <= hdr_queue;
      ev_length_reg <= hdr_length;
    end
  end

  assign ev_valid  = ev_valid_reg;
  assign ev_kind   = `MTM_EV_DROP;
  assign ev_reason = `MTM_DROP_POLICED;
  assign ev_queue  = ev_queue_reg;
  assign ev_color  = `MTM_COLOR_RED;
  assign ev_length = ev_length_reg;

endmodule
