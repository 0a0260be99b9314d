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
  localparam EXT_W = TOKEN_W + 2;
  localparam TIME_W = 14;
  localparam MODE_W = 2;
  localparam HALF_W = RATE_W / 2;
  localparam SPAN_W = TIME_W / 2;
  localparam PART_W = SPAN_W + HALF_W;
  localparam GROW_W = TIME_W + RATE_W;
  localparam PROD_W = 2 * GROW_W;
  localparam SUM_W = TOKEN_W + 1;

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

  // Slot phases: read, load the word and decide the previous operation, write the
  // previous operation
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

  // Operation from issue to decision
  reg a_valid_reg;
  reg [OP_W-1:0] a_kind_reg;
  reg a_packet_reg;
  reg [HQ_PTR_W-1:0] a_entry_reg;
  reg [POLICER_W-1:0] a_index_reg;
  reg [TIME_W-1:0] a_time_reg;
  reg a_same_reg;

  // Operation from its decision to its write
  reg w_valid_reg;
  reg [OP_W-1:0] w_kind_reg;
  reg w_packet_reg;
  reg [HQ_PTR_W-1:0] w_entry_reg;
  reg [POLICER_W-1:0] w_index_reg;
  reg [TIME_W-1:0] w_time_reg;

  // Working word
  reg [TIME_W-1:0] wk_elapsed_reg;
  reg [RATE_W-1:0] wk_cir_reg;
  reg [RATE_W-1:0] wk_pir_reg;
  reg [DEPTH_W-1:0] wk_cbs_reg;
  reg [DEPTH_W-1:0] wk_pbs_reg;
  reg [MODE_W-1:0] wk_mode_reg;
  reg [TOKEN_W:0] wk_tc_reg;
  reg [TOKEN_W:0] wk_tp_reg;
  reg [PROD_W-1:0] wk_tc_grow_reg;
  reg [PROD_W-1:0] wk_tp_grow_reg;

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

  // Find work for the slot
  wire slot_start = !init_busy_reg && (phase_reg == PHASE_READ);
  wire police_waiting = hq_valid_reg[police_ptr_reg] && !hq_done_reg[police_ptr_reg];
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

  // Move operations down the pipeline
  always @(posedge clk) begin
    if (!rst_n) begin
      a_valid_reg <= 1'b0;
      w_valid_reg <= 1'b0;
    end else begin
      if (slot_start) begin
        a_valid_reg <= issue;
        w_valid_reg <= a_valid_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (!local_rst_n) begin
      a_packet_reg <= 1'b0;
      w_packet_reg <= 1'b0;
    end else if (slot_start) begin
      a_packet_reg <= issue_packet;
      w_packet_reg <= a_packet_reg;
    end
  end

  always @(posedge clk) begin
    if (slot_start) begin
      a_kind_reg  <= issue_kind;
      a_entry_reg <= police_ptr_reg;
      a_index_reg <= issue_index;
      a_time_reg  <= issue_time;
      a_same_reg  <= a_valid_reg && (a_index_reg == issue_index);
      w_kind_reg  <= a_kind_reg;
      w_entry_reg <= a_entry_reg;
      w_index_reg <= a_index_reg;
      w_time_reg  <= a_time_reg;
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

  wire host_answer = w_valid_reg && (w_kind_reg == OP_HOST) && (phase_reg == PHASE_WRITE);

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

  // Read the word, taking the parameters of a host write just before
  wire host_write_ahead = a_same_reg && (w_kind_reg == OP_HOST) && host_write_reg;
  wire [WORD_W-1:0] read_word = host_write_ahead ?
      set_field(ram_rdata, host_field_reg, host_value_reg) : ram_rdata;
  wire [TIME_W-1:0] last_time = a_same_reg ? w_time_reg : read_word[TIME_LSB+:TIME_W];

  always @(posedge clk) begin
    if (phase_reg == PHASE_LOAD && a_valid_reg) begin
      wk_elapsed_reg <= a_time_reg - last_time;
      wk_cir_reg     <= read_word[CIR_LSB+:RATE_W];
      wk_pir_reg     <= read_word[PIR_LSB+:RATE_W];
      wk_cbs_reg     <= read_word[CBS_LSB+:DEPTH_W];
      wk_pbs_reg     <= read_word[PBS_LSB+:DEPTH_W];
      wk_mode_reg    <= read_word[MODE_LSB+:MODE_W];
    end
  end

  // Multiply each half of the elapsed time by each half of the rate and reduce the
  // four products to a sum and a carry word. The next cycle adds both to the bucket,
  // because the whole product and the add do not fit one cycle.
  function [PROD_W-1:0] products;
    input [TIME_W-1:0] elapsed;
    input [RATE_W-1:0] rate;
    reg [PART_W-1:0] low_low;
    reg [PART_W-1:0] low_high;
    reg [PART_W-1:0] high_low;
    reg [PART_W-1:0] high_high;
    reg [GROW_W-1:0] term_a;
    reg [GROW_W-1:0] term_b;
    reg [GROW_W-1:0] term_c;
    reg [GROW_W-1:0] term_d;
    reg [GROW_W-1:0] sum_1;
    reg [GROW_W-1:0] carry_1;
    reg [GROW_W-1:0] sum_2;
    reg [GROW_W-1:0] carry_2;
    begin
      low_low   = elapsed[SPAN_W-1:0] * rate[HALF_W-1:0];
      low_high  = elapsed[SPAN_W-1:0] * rate[RATE_W-1:HALF_W];
      high_low  = elapsed[TIME_W-1:SPAN_W] * rate[HALF_W-1:0];
      high_high = elapsed[TIME_W-1:SPAN_W] * rate[RATE_W-1:HALF_W];
      term_a    = {{(GROW_W - PART_W) {1'b0}}, low_low};
      term_b    = {{(GROW_W - PART_W) {1'b0}}, low_high} << HALF_W;
      term_c    = {{(GROW_W - PART_W) {1'b0}}, high_low} << SPAN_W;
      term_d    = {{(GROW_W - PART_W) {1'b0}}, high_high} << (SPAN_W + HALF_W);
      sum_1     = term_a ^ term_b ^ term_c;
      carry_1   = ((term_a & term_b) | (term_a & term_c) | (term_b & term_c)) << 1;
      sum_2     = sum_1 ^ carry_1 ^ term_d;
      carry_2   = ((sum_1 & carry_1) | (sum_1 & term_d) | (carry_1 & term_d)) << 1;
      products  = {carry_2, sum_2};
    end
  endfunction

  function [SUM_W-1:0] refill;
    input [TOKEN_W-1:0] tokens;
    input [PROD_W-1:0] parts;
    reg [SUM_W-1:0] term_a;
    reg [SUM_W-1:0] term_b;
    reg [SUM_W-1:0] term_c;
    reg [SUM_W-1:0] sum_1;
    reg [SUM_W-1:0] carry_1;
    begin
      term_a  = {1'b0, tokens};
      term_b  = {{(SUM_W - GROW_W) {1'b0}}, parts[GROW_W-1:0]};
      term_c  = {{(SUM_W - GROW_W) {1'b0}}, parts[PROD_W-1:GROW_W]};
      sum_1   = term_a ^ term_b ^ term_c;
      carry_1 = ((term_a & term_b) | (term_a & term_c) | (term_b & term_c)) << 1;
      refill  = sum_1 + carry_1;
    end
  endfunction

  always @(posedge clk) begin
    if (phase_reg == PHASE_WRITE && a_valid_reg) begin
      wk_tc_grow_reg <= products(wk_elapsed_reg, wk_cir_reg);
      wk_tp_grow_reg <= products(wk_elapsed_reg, wk_pir_reg);
    end
  end

  // Take the buckets, and refill them once their growth is known. A word read before
  // the previous operation on the same policer was written takes that operation's
  // buckets instead, which are in the result registers from the cycle after this
  // one's load.
  always @(posedge clk) begin
    if (phase_reg == PHASE_LOAD && a_valid_reg) begin
      wk_tc_reg <= {1'b0, read_word[TC_LSB+:TOKEN_W]};
      wk_tp_reg <= {1'b0, read_word[TP_LSB+:TOKEN_W]};
    end else if (phase_reg == PHASE_WRITE && a_valid_reg && a_same_reg) begin
      wk_tc_reg <= {1'b0, res_tc_reg};
      wk_tp_reg <= {1'b0, res_tp_reg};
    end else if (slot_start && a_valid_reg) begin
      wk_tc_reg <= refill(wk_tc_reg[TOKEN_W-1:0], wk_tc_grow_reg);
      wk_tp_reg <= refill(wk_tp_reg[TOKEN_W-1:0], wk_tp_grow_reg);
    end
  end

  // Cap and test the packet in one cycle. The differences against the depth and
  // against the packet are formed side by side, so that only one carry chain lies
  // before the color.
  wire [LEN_W-1:0] packet_length = hq_length[w_entry_reg];
  wire [COLOR_W-1:0] given_color = wk_mode_reg[`MTM_PO_MODE_AWARE] ?
      hq_color[w_entry_reg] : `MTM_COLOR_GREEN;
  wire [DEPTH_W-1:0] bytes = {{(DEPTH_W - LEN_W) {1'b0}}, packet_length};

  wire [EXT_W-1:0] tc_ext = {1'b0, wk_tc_reg};
  wire [EXT_W-1:0] tp_ext = {1'b0, wk_tp_reg};
  wire [EXT_W-1:0] cbs_ext = {2'b00, wk_cbs_reg, {FRAC_W{1'b0}}};
  wire [EXT_W-1:0] pbs_ext = {2'b00, wk_pbs_reg, {FRAC_W{1'b0}}};
  wire [EXT_W-1:0] bytes_ext = {2'b00, bytes, {FRAC_W{1'b0}}};

  wire [EXT_W-1:0] over_tc = tc_ext + ~cbs_ext;
  wire [EXT_W-1:0] over_tp = tp_ext + ~pbs_ext;
  wire [EXT_W-1:0] rest_tc = tc_ext - bytes_ext;
  wire [EXT_W-1:0] rest_tp = tp_ext - bytes_ext;

  wire tc_full = !over_tc[EXT_W-1];
  wire tp_full = !over_tp[EXT_W-1];
  wire fits_tc = tc_full ? (wk_cbs_reg >= bytes) : !rest_tc[EXT_W-1];
  wire fits_tp = tp_full ? (wk_pbs_reg >= bytes) : !rest_tp[EXT_W-1];
  wire [TOKEN_W-1:0] cap_tc = tc_full ? cbs_ext[TOKEN_W-1:0] : wk_tc_reg[TOKEN_W-1:0];
  wire [TOKEN_W-1:0] cap_tp = tp_full ? pbs_ext[TOKEN_W-1:0] : wk_tp_reg[TOKEN_W-1:0];
  wire [TOKEN_W-1:0] paid_tc = tc_full ?
      {wk_cbs_reg - bytes, {FRAC_W{1'b0}}} : rest_tc[TOKEN_W-1:0];
  wire [TOKEN_W-1:0] paid_tp = tp_full ?
      {wk_pbs_reg - bytes, {FRAC_W{1'b0}}} : rest_tp[TOKEN_W-1:0];

  wire red = (given_color == `MTM_COLOR_RED) || !fits_tp;
  wire yellow = !red && ((given_color == `MTM_COLOR_YELLOW) || !fits_tc);
  wire green = !red && !yellow;
  wire [COLOR_W-1:0] result_color = red ? `MTM_COLOR_RED :
      yellow ? `MTM_COLOR_YELLOW : `MTM_COLOR_GREEN;
  wire result_drop = red && wk_mode_reg[`MTM_PO_MODE_DROP_RED];

  wire charge_tc = w_packet_reg && green;
  wire charge_tp = w_packet_reg && !red;
  wire [TOKEN_W-1:0] next_tc = charge_tc ? paid_tc : cap_tc;
  wire [TOKEN_W-1:0] next_tp = charge_tp ? paid_tp : cap_tp;

  wire decide = (phase_reg == PHASE_LOAD) && w_valid_reg;

  always @(posedge clk) begin
    if (decide) begin
      res_tc_reg <= next_tc;
      res_tp_reg <= next_tp;
    end
  end

  // Keep the parameter that a host read asked for, because the next operation loads
  // the working word before the answer
  reg [DEPTH_W-1:0] host_param_reg;

  always @(posedge clk) begin
    if (decide && w_kind_reg == OP_HOST) begin
      case ({{(`MTM_FIELD_W - 3) {1'b0}}, host_field_reg})
        `MTM_FLD_PO_CIR: host_param_reg <= wk_cir_reg;
        `MTM_FLD_PO_PIR: host_param_reg <= wk_pir_reg;
        `MTM_FLD_PO_CBS: host_param_reg <= wk_cbs_reg;
        `MTM_FLD_PO_PBS: host_param_reg <= wk_pbs_reg;
        default:         host_param_reg <= {{(DEPTH_W - MODE_W) {1'b0}}, wk_mode_reg};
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
      if (decide && w_packet_reg) begin
        hq_done_reg[w_entry_reg] <= 1'b1;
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
        end else if (decide && w_packet_reg && w_entry_reg == SLOT_PTR) begin
          hq_color[slot] <= result_color;
          hq_drop[slot]  <= result_drop;
        end
      end
    end
  endgenerate

  // Drive the policer RAM: reads at the slot start, writes one cycle later
  wire ram_write = w_valid_reg && (phase_reg == PHASE_WRITE);
  wire host_field_write = (w_kind_reg == OP_HOST) && host_write_reg;

  reg [WORD_W-1:0] write_mask;

  always @(*) begin
    write_mask = {{(WORD_W - STATE_W) {1'b0}}, {STATE_W{1'b1}}};
    if (host_field_write) begin
      write_mask = set_field(write_mask, host_field_reg, {DEPTH_W{1'b1}});
    end
  end

  wire [WORD_W-1:0] state_word = {
    {(WORD_W - STATE_W) {1'b0}}, w_time_reg, res_tp_reg, res_tc_reg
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
      ram_write ? w_index_reg : issue_index;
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
