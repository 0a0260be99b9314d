// Malaga-TM admission

`include "mtm_defs.vh"

module mtm_admit #(
    parameter QUEUE_W = `MTM_QUEUE_W,
    parameter BEAM_W  = `MTM_BEAM_W,
    parameter BUF_W   = `MTM_BUF_W,
    parameter REC_W   = `MTM_REC_W,
    parameter ENT_W   = `MTM_ENT_W,
    parameter GROUP_W = `MTM_GROUP_W
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        dp_rst,
    output wire        init_done,
    input  wire [ 3:0] cfg_alpha,
    input  wire [15:0] cfg_lfsr_seed,
    input  wire        lfsr_load,

    input  wire                    hdr_valid,
    output wire                    hdr_ready,
    input  wire [     QUEUE_W-1:0] hdr_queue,
    input  wire [      BEAM_W-1:0] hdr_beam,
    input  wire                    hdr_mcast,
    input  wire [     GROUP_W-1:0] hdr_group,
    input  wire [`MTM_COLOR_W-1:0] hdr_color,
    input  wire [  `MTM_LEN_W-1:0] hdr_length,
    input  wire                    hdr_policed,
    input  wire [             3:0] hdr_ip_version,
    input  wire [             1:0] hdr_ecn,

    input  wire                   ib_valid,
    output wire                   ib_ready,
    input  wire [`MTM_DATA_W-1:0] ib_data,
    input  wire [`MTM_KEEP_W-1:0] ib_keep,
    input  wire                   ib_last,
    input  wire                   ib_len_error,

    output wire                      pk_valid,
    input  wire                      pk_ready,
    output wire [   `MTM_DATA_W-1:0] pk_data,
    output wire [   `MTM_KEEP_W-1:0] pk_keep,
    output wire                      pk_last,
    output wire                      pk_len_error,
    output wire                      pk_first,
    output wire [QUEUE_W-BEAM_W-1:0] pk_class,
    output wire [   (1<<BEAM_W)-1:0] pk_copy_mask,
    output wire [ `MTM_REFCNT_W-1:0] pk_copies,
    output wire [       QUEUE_W-1:0] pk_owner,
    output wire [    `MTM_LEN_W-1:0] pk_length,
    output wire [  `MTM_COLOR_W-1:0] pk_color,
    output wire                      pk_marked,

    input  wire                  rl_valid,
    output wire                  rl_ready,
    input  wire [   QUEUE_W-1:0] rl_queue,
    input  wire [`MTM_LEN_W-1:0] rl_length,
    input  wire                  rl_copy,
    input  wire                  rl_entry,
    input  wire                  rl_free,
    input  wire [   QUEUE_W-1:0] rl_owner,

    input wire               qf_valid,
    input wire [QUEUE_W-1:0] qf_queue,
    input wire               qf_flush,
    input wire               qf_quarantine,
    output wire              qf_room,
    input wire               entry_free,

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

    output wire                   drop_valid,
    output wire [`MTM_DROP_W-1:0] drop_reason,

    output wire                    ev_valid,
    output wire [   `MTM_EV_W-1:0] ev_kind,
    output wire [ `MTM_DROP_W-1:0] ev_reason,
    output wire [     QUEUE_W-1:0] ev_queue,
    output wire [`MTM_COLOR_W-1:0] ev_color,
    output wire [  `MTM_LEN_W-1:0] ev_length
);

  localparam CLASS_W = QUEUE_W - BEAM_W;
  localparam NUM_QUEUES = 1 << QUEUE_W;
  localparam NUM_BEAMS = 1 << BEAM_W;
  localparam DATA_W = `MTM_DATA_W;
  localparam KEEP_W = `MTM_KEEP_W;
  localparam LEN_W = `MTM_LEN_W;
  localparam COLOR_W = `MTM_COLOR_W;
  localparam REFCNT_W = `MTM_REFCNT_W;
  localparam DROP_W = `MTM_DROP_W;
  localparam RC_W = `MTM_RC_W;

  // Counts of buffers
  localparam CNT_W = BUF_W + 1;
  localparam NBUF_W = LEN_W - 7;
  localparam COUNTS_W = 3 * CNT_W;
  localparam [CNT_W-1:0] TOTAL_BUFFERS = 1 << BUF_W;

  // Admit queue word
  localparam USAGE_LSB = 0;
  localparam CHARGED_LSB = CNT_W;
  localparam RESERVED_LSB = 2 * CNT_W;
  localparam FLUSH_BIT = 3 * CNT_W;
  localparam PROFILE_LSB = 3 * CNT_W + 2;
  localparam AVERAGE_LSB = 3 * CNT_W + 6;
  localparam AVG_W = CNT_W + 8;
  localparam WORD_W = 3 * CNT_W + 6 + AVG_W;
  localparam [WORD_W-1:0] USAGE_MASK = {{(WORD_W - CNT_W) {1'b0}}, {CNT_W{1'b1}}} << USAGE_LSB;
  localparam [WORD_W-1:0] CHARGED_MASK = {{(WORD_W - CNT_W) {1'b0}}, {CNT_W{1'b1}}} << CHARGED_LSB;
  localparam [WORD_W-1:0] RESERVED_MASK = {{(WORD_W - CNT_W) {1'b0}}, {CNT_W{1'b1}}} <<
      RESERVED_LSB;
  localparam [WORD_W-1:0] FLAGS_MASK = {{(WORD_W - 2) {1'b0}}, 2'b11} << FLUSH_BIT;
  localparam [WORD_W-1:0] PROFILE_MASK = {{(WORD_W - 4) {1'b0}}, 4'hF} << PROFILE_LSB;
  localparam [WORD_W-1:0] AVERAGE_MASK = {{(WORD_W - AVG_W) {1'b0}}, {AVG_W{1'b1}}} << AVERAGE_LSB;
  localparam [WORD_W-1:0] ALL_MASK = {WORD_W{1'b1}};
  localparam [WORD_W-1:0] SETTINGS_MASK = RESERVED_MASK | PROFILE_MASK;

  // Frame phases, one-hot: arrival read, other read, capture, check, decide and
  // arrival write, other write
  localparam PHASES = 6;
  localparam [PHASES-1:0] PHASE_FIRST = 1;
  localparam P_ARRIVAL = 0;
  localparam P_OTHER = 1;
  localparam P_CAPTURE = 2;
  localparam P_CHECK = 3;
  localparam P_DECIDE = 4;
  localparam P_COMMIT = 5;

  localparam OP_W = 2;
  localparam [OP_W-1:0] OP_RELEASE = 2'd0;
  localparam [OP_W-1:0] OP_FLAGS = 2'd1;
  localparam [OP_W-1:0] OP_HOST = 2'd2;

  localparam DECISION_DEPTH = 4;
  localparam DECISION_W = 4 + QUEUE_W + NUM_BEAMS + REFCNT_W + LEN_W + COLOR_W;
  localparam FLAG_EVENT_DEPTH = 4;
  localparam FLAG_EVENT_W = QUEUE_W + 2;

  function [NBUF_W-1:0] buffers_of;
    input [LEN_W-1:0] length;
    begin
      buffers_of = {1'b0, length[LEN_W-1:8]} + {{(NBUF_W - 1) {1'b0}}, |length[7:0]};
    end
  endfunction

  wire local_rst_n = rst_n && !dp_rst;

  // Initialization and frame phase
  reg init_active_reg;
  reg init_full_reg;
  reg [QUEUE_W-1:0] init_index_reg;
  reg init_done_reg;
  reg [PHASES-1:0] phase_reg;

  wire copies_init_done;
  wire running = rst_n && init_done_reg && copies_init_done && !dp_rst;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_active_reg <= 1'b1;
      init_full_reg   <= 1'b1;
      init_index_reg  <= {QUEUE_W{1'b0}};
      init_done_reg   <= 1'b0;
      phase_reg       <= PHASE_FIRST;
    end else begin
      phase_reg <= {phase_reg[PHASES-2:0], phase_reg[PHASES-1]};
      if (dp_rst) begin
        init_active_reg <= 1'b1;
        init_full_reg   <= 1'b0;
        init_index_reg  <= {QUEUE_W{1'b0}};
        init_done_reg   <= 1'b0;
      end else if (init_active_reg) begin
        init_index_reg <= init_index_reg + 1'b1;
        if (&init_index_reg) begin
          init_active_reg <= 1'b0;
          init_done_reg   <= 1'b1;
        end
      end
    end
  end

  assign init_done = init_done_reg && copies_init_done;

  wire at_arrival = running && phase_reg[P_ARRIVAL];
  wire at_other = running && phase_reg[P_OTHER];

  // Register the alpha exponent, a quasi-static setting
  reg [3:0] alpha_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      alpha_reg <= 4'd6;
    end else begin
      alpha_reg <= cfg_alpha;
    end
  end

  // Fan packets out into copies and look up their WRED profiles a frame ahead
  wire e_valid;
  wire [QUEUE_W-1:0] e_queue;
  wire [COLOR_W-1:0] e_color;
  wire [LEN_W-1:0] e_length;
  wire e_first;
  wire e_last;
  wire e_pseudo;
  wire e_policed;
  wire e_capable;
  wire e_rewrite4;
  wire e_rewrite6;
  wire w_below;
  wire w_above;
  wire w_select;
  wire w_ecn;
  wire [3:0] w_shift;
  wire w_draw;
  wire [AVG_W-1:0] average_new;
  wire [31:0] config_read;
  wire host_config_access;
  wire [WORD_W-1:0] ram_rdata;

  // Take one copy per frame
  wire decision_space;
  reg a_valid_reg;
  reg [QUEUE_W-1:0] a_queue_reg;
  reg [LEN_W-1:0] a_length_reg;
  reg [COLOR_W-1:0] a_color_reg;
  reg a_first_reg;
  reg a_last_reg;
  reg a_pseudo_reg;
  reg a_policed_reg;
  reg a_capable_reg;
  reg a_rewrite4_reg;
  reg a_rewrite6_reg;
  reg [NBUF_W-1:0] a_nbuf_reg;
  reg [COUNTS_W+1:0] a_word_reg;
  reg [AVG_W-1:0] a_average_reg;

  wire arrival_take = at_arrival && e_valid && decision_space;

  always @(posedge clk) begin
    if (!local_rst_n) begin
      a_valid_reg <= 1'b0;
    end else if (phase_reg[P_ARRIVAL]) begin
      a_valid_reg <= arrival_take;
    end
  end

  always @(posedge clk) begin
    if (arrival_take) begin
      a_queue_reg    <= e_queue;
      a_length_reg   <= e_length;
      a_color_reg    <= e_color;
      a_first_reg    <= e_first;
      a_last_reg     <= e_last;
      a_pseudo_reg   <= e_pseudo;
      a_policed_reg  <= e_policed;
      a_capable_reg  <= e_capable;
      a_rewrite4_reg <= e_rewrite4;
      a_rewrite6_reg <= e_rewrite6;
      a_nbuf_reg     <= buffers_of(e_length);
    end
    if (phase_reg[P_OTHER]) begin
      a_word_reg    <= ram_rdata[COUNTS_W+1:0];
      a_average_reg <= ram_rdata[AVERAGE_LSB+:AVG_W];
    end
  end

  // A copy that stands for a whole dropped packet writes no average
  wire a_real = a_valid_reg && !a_pseudo_reg;


  // Hold one release transfer until its words are updated
  reg rel_valid_reg;
  reg [QUEUE_W-1:0] rel_queue_reg;
  reg [QUEUE_W-1:0] rel_owner_reg;
  reg [NBUF_W-1:0] rel_nbuf_reg;
  reg rel_copy_reg;
  reg rel_entry_reg;
  reg rel_free_reg;

  assign rl_ready = running && !rel_valid_reg;

  wire rel_take = rl_valid && rl_ready;

  // A record free whose owner is not the queue of the copy in the same transfer goes to
  // the free slot, through a short queue, so that the port can take the next transfer
  localparam FREE_QUEUE_W = QUEUE_W + NBUF_W;
  localparam FREE_QUEUE_DEPTH = 2;

  wire free_space;
  wire free_waiting;
  wire [FREE_QUEUE_W-1:0] free_head;
  wire free_start;
  wire rl_split = rl_copy && rl_free && (rl_queue != rl_owner);
  wire free_push = rel_take && rl_split && free_space;

  mtm_fifo #(
      .WIDTH(FREE_QUEUE_W),
      .DEPTH(FREE_QUEUE_DEPTH)
  ) u_free_fifo (
      .clk    (clk),
      .rst_n  (local_rst_n),
      .s_valid(free_push),
      .s_ready(free_space),
      .s_data ({rl_owner, buffers_of(rl_length)}),
      .m_valid(free_waiting),
      .m_ready(free_start),
      .m_data (free_head),
      .count  ()
  );

  wire [QUEUE_W-1:0] free_head_owner = free_head[FREE_QUEUE_W-1:NBUF_W];

  // Free slot: a read in cycle 3 and the write in cycle 3 of the next frame
  reg free_pending_reg;
  reg [QUEUE_W-1:0] free_owner_reg;
  reg [NBUF_W-1:0] free_nbuf_reg;

  // Queue flag changes from qman
  localparam FLAG_COUNT_W = $clog2(FLAG_EVENT_DEPTH + 1);

  wire flag_event_valid;
  wire [FLAG_EVENT_W-1:0] flag_event_data;
  wire flag_event_ready;
  wire [FLAG_COUNT_W-1:0] flag_event_count;

  mtm_fifo #(
      .WIDTH(FLAG_EVENT_W),
      .DEPTH(FLAG_EVENT_DEPTH)
  ) u_flag_fifo (
      .clk    (clk),
      .rst_n  (local_rst_n),
      .s_valid(qf_valid),
      .s_ready(),
      .s_data ({qf_queue, qf_flush, qf_quarantine}),
      .m_valid(flag_event_valid),
      .m_ready(flag_event_ready),
      .m_data (flag_event_data),
      .count  (flag_event_count)
  );

  // Give qman room for a flag change only while the FIFO will hold at most one. qman
  // can have two more changes in flight in its pipeline behind the one it issues.
  localparam [FLAG_COUNT_W:0] FLAG_ROOM_LIMIT = FLAG_EVENT_DEPTH - 3;

  wire [FLAG_COUNT_W:0] flag_count_next = {1'b0, flag_event_count} +
      {{FLAG_COUNT_W{1'b0}}, qf_valid} - {{FLAG_COUNT_W{1'b0}}, flag_event_ready};
  reg flag_room_reg;

  always @(posedge clk) begin
    if (!local_rst_n) begin
      flag_room_reg <= 1'b1;
    end else begin
      flag_room_reg <= flag_count_next <= FLAG_ROOM_LIMIT;
    end
  end

  assign qf_room = flag_room_reg;

  // Grant the other slot: flag change, then host, then release
  reg host_busy_reg;

  // A word that the free slot has read and not yet written takes no host request and no
  // release that frees a record, which could change its charged count or reservation.
  // A copy end alone writes only the usage count, so it goes ahead to keep one copy
  // release a frame.
  wire [QUEUE_W-1:0] release_addr = rel_copy_reg ? rel_queue_reg : rel_owner_reg;
  wire rel_pair = rel_copy_reg && rel_free_reg && (rel_queue_reg == rel_owner_reg);
  wire rel_charges = rel_copy_reg ? rel_pair : rel_free_reg;
  wire host_conflict = free_pending_reg && (host_req_index[QUEUE_W-1:0] == free_owner_reg);
  wire release_conflict = free_pending_reg && rel_charges && (release_addr == free_owner_reg);
  wire host_wants_slot = host_req_valid && !host_busy_reg && !host_conflict;
  wire grant_flags = at_other && flag_event_valid;
  wire grant_host = at_other && !flag_event_valid && host_wants_slot;
  wire grant_release = at_other && !flag_event_valid && !host_wants_slot && rel_valid_reg &&
      !release_conflict;

  assign flag_event_ready = grant_flags;

  reg [QUEUE_W-1:0] other_addr;

  always @(*) begin
    if (grant_flags) begin
      other_addr = flag_event_data[FLAG_EVENT_W-1:2];
    end else if (grant_host) begin
      other_addr = host_req_index[QUEUE_W-1:0];
    end else if (rel_copy_reg) begin
      other_addr = rel_queue_reg;
    end else begin
      other_addr = rel_owner_reg;
    end
  end

  // Decode a host request as it is taken
  reg host_init_reply_reg;
  reg [`MTM_TABLE_W-1:0] host_table_reg;
  reg host_write_reg;
  reg [`MTM_FIELD_W-1:0] host_field_reg;
  reg [BEAM_W-1:0] host_index_reg;
  reg [7:0] host_group_reg;
  reg [31:0] host_data_reg;
  reg [CNT_W-1:0] host_value_reg;
  reg [RC_W-1:0] host_code_reg;
  reg host_rsp_valid_reg;
  reg [RC_W-1:0] host_rsp_code_reg;

  wire init_reply = rst_n && !init_done_reg && !host_busy_reg && !dp_rst;
  assign host_req_ready = init_reply || grant_host;

  wire table_admit = (host_req_table == `MTM_TBL_ADMIT_QUEUE);
  wire table_cap = (host_req_table == `MTM_TBL_BEAM_CAP);
  wire table_group = (host_req_table == `MTM_TBL_GROUP);
  wire table_wred = (host_req_table == `MTM_TBL_WRED);
  wire op_read = (host_req_op == `MTM_OP_READ);
  wire op_write = (host_req_op == `MTM_OP_WRITE);

  reg  field_known;
  reg  field_writable;
  reg  index_ok;

  always @(*) begin
    if (table_admit) begin
      field_known = (host_req_field <= `MTM_FLD_AQ_AVERAGE);
      field_writable = (host_req_field == `MTM_FLD_AQ_RESERVED) ||
          (host_req_field == `MTM_FLD_AQ_PROFILE);
      index_ok = (host_req_index < NUM_QUEUES);
    end else if (table_cap) begin
      field_known = (host_req_field == `MTM_FLD_BC_CAP) || (host_req_field == `MTM_FLD_BC_USAGE);
      field_writable = (host_req_field == `MTM_FLD_BC_CAP);
      index_ok = (host_req_index < NUM_BEAMS);
    end else if (table_group) begin
      field_known = (host_req_field == `MTM_FLD_GR_MASK);
      field_writable = 1'b1;
      index_ok = (host_req_index < (1 << GROUP_W));
    end else begin
      field_known = (host_req_field <= `MTM_FLD_WR_SHIFT);
      field_writable = 1'b1;
      index_ok = (host_req_index < 16'd16);
    end
  end

  wire [CNT_W-1:0] host_value = (host_req_data > {{(64 - CNT_W) {1'b0}}, TOTAL_BUFFERS}) ?
      TOTAL_BUFFERS : host_req_data[CNT_W-1:0];

  reg [RC_W-1:0] host_code;

  always @(*) begin
    if (!table_admit && !table_cap && !table_group && !table_wred) begin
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

  always @(posedge clk) begin
    if (!rst_n) begin
      host_busy_reg       <= 1'b0;
      host_init_reply_reg <= 1'b0;
    end else if (dp_rst) begin
      host_busy_reg       <= 1'b0;
      host_init_reply_reg <= 1'b0;
    end else begin
      host_init_reply_reg <= host_req_valid && init_reply;
      if (host_req_valid && host_req_ready) begin
        host_busy_reg <= 1'b1;
      end else if (host_rsp_valid_reg) begin
        host_busy_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (grant_host) begin
      host_table_reg <= host_req_table;
      host_write_reg <= op_write;
      host_field_reg <= host_req_field;
      host_index_reg <= host_req_index[BEAM_W-1:0];
      host_group_reg <= host_req_index[7:0];
      host_value_reg <= host_value;
      host_code_reg  <= host_code;
    end
  end

  mtm_admit_copies #(
      .QUEUE_W(QUEUE_W),
      .BEAM_W (BEAM_W),
      .BUF_W  (BUF_W),
      .GROUP_W(GROUP_W)
  ) u_copies (
      .clk           (clk),
      .rst_n         (rst_n),
      .dp_rst        (dp_rst),
      .running       (running),
      .phase         (phase_reg),
      .init_done     (copies_init_done),
      .hdr_valid     (hdr_valid),
      .hdr_ready     (hdr_ready),
      .hdr_queue     (hdr_queue),
      .hdr_mcast     (hdr_mcast),
      .hdr_group     (hdr_group),
      .hdr_color     (hdr_color),
      .hdr_length    (hdr_length),
      .hdr_policed   (hdr_policed),
      .hdr_ip_version(hdr_ip_version),
      .hdr_ecn       (hdr_ecn),
      .e_valid       (e_valid),
      .e_take        (arrival_take),
      .e_queue       (e_queue),
      .e_color       (e_color),
      .e_length      (e_length),
      .e_first       (e_first),
      .e_last        (e_last),
      .e_pseudo      (e_pseudo),
      .e_policed     (e_policed),
      .e_capable     (e_capable),
      .e_rewrite4    (e_rewrite4),
      .e_rewrite6    (e_rewrite6),
      .q_profile     (ram_rdata[PROFILE_LSB+:4]),
      .q_level       (ram_rdata[AVERAGE_LSB+8+:CNT_W]),
      .a_real        (a_real),
      .a_queue       (a_queue_reg),
      .a_level_new   (average_new[AVG_W-1:8]),
      .w_below       (w_below),
      .w_above       (w_above),
      .w_select      (w_select),
      .w_ecn         (w_ecn),
      .w_shift       (w_shift),
      .w_draw        (w_draw),
      .lfsr_seed     (cfg_lfsr_seed),
      .lfsr_load     (lfsr_load),
      .host_access   (host_config_access),
      .host_table    (host_table_reg),
      .host_write    (host_write_reg),
      .host_field    (host_field_reg[3:0]),
      .host_index    (host_group_reg),
      .host_data     (host_data_reg),
      .host_read     (config_read)
  );

  // Start the other slot
  reg x_valid_reg;
  reg [OP_W-1:0] x_op_reg;
  reg [QUEUE_W-1:0] x_addr_reg;
  reg x_copy_reg;
  reg x_free_reg;
  reg x_entry_reg;
  reg x_flush_reg;
  reg x_quarantine_reg;
  reg [COUNTS_W-1:0] x_word_reg;
  reg x_same_queue_reg;
  reg x_write_reg;

  always @(posedge clk) begin
    if (!local_rst_n) begin
      x_valid_reg <= 1'b0;
    end else if (phase_reg[P_OTHER]) begin
      x_valid_reg <= grant_flags || grant_host || grant_release;
    end else if (phase_reg[P_COMMIT]) begin
      x_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (at_other) begin
      x_addr_reg <= other_addr;
      x_op_reg <= grant_flags ? OP_FLAGS : grant_host ? OP_HOST : OP_RELEASE;
      x_copy_reg <= rel_copy_reg;
      x_free_reg <= rel_charges;
      x_entry_reg <= rel_entry_reg;
      x_flush_reg <= flag_event_data[1];
      x_quarantine_reg <= flag_event_data[0];
    end
    if (phase_reg[P_CAPTURE]) begin
      x_word_reg <= ram_rdata[COUNTS_W-1:0];
      x_same_queue_reg <= (x_addr_reg == a_queue_reg);
    end
  end

  // The group and WRED tables are served from their own RAM in the capture cycle
  wire host_config_table = (host_table_reg == `MTM_TBL_GROUP) || (host_table_reg == `MTM_TBL_WRED);

  assign host_config_access = x_valid_reg && (x_op_reg == OP_HOST) &&
      (host_code_reg == `MTM_RC_OK) && host_config_table;

  // The data register of a read collects the fields that the accounts do not keep: the
  // profile or the average from the word read in cycle 1, then in cycle 4 a group or
  // WRED word, or the average that the arrival of the frame has just written
  wire host_read_slot = x_valid_reg && (x_op_reg == OP_HOST) && !host_write_reg;
  wire host_profile = (host_field_reg == `MTM_FLD_AQ_PROFILE);
  wire host_queue_table = (host_table_reg == `MTM_TBL_ADMIT_QUEUE);

  always @(posedge clk) begin
    if (grant_host) begin
      host_data_reg <= host_req_data[31:0];
    end else if (host_read_slot && phase_reg[P_CAPTURE] && host_queue_table) begin
      host_data_reg <= host_profile ? {28'd0, ram_rdata[PROFILE_LSB+:4]} :
          {{(32 - AVG_W) {1'b0}}, ram_rdata[AVERAGE_LSB+:AVG_W]};
    end else if (host_read_slot && phase_reg[P_DECIDE]) begin
      if (host_config_table) begin
        host_data_reg <= config_read;
      end else if (host_queue_table && !host_profile && a_real && x_same_queue_reg) begin
        host_data_reg <= {{(32 - AVG_W) {1'b0}}, average_new};
      end
    end
  end

  // Start a queued record free when the other slot of the frame leaves its charged count
  // and reservation alone. The arrival of the frame and the next one take the new
  // charged count forward.
  wire x_charges = x_valid_reg && ((x_op_reg != OP_RELEASE) || x_free_reg);

  assign free_start = running && phase_reg[P_CHECK] && !free_pending_reg && free_waiting &&
      !(x_charges && (x_addr_reg == free_head_owner));
  wire free_commit = running && phase_reg[P_CHECK] && free_pending_reg;

  always @(posedge clk) begin
    if (!local_rst_n) begin
      free_pending_reg <= 1'b0;
    end else if (free_start) begin
      free_pending_reg <= 1'b1;
    end else if (free_commit) begin
      free_pending_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (free_start) begin
      free_owner_reg <= free_head_owner;
      free_nbuf_reg  <= free_head[NBUF_W-1:0];
    end
  end

  // Packet built from its copy decisions
  reg acc_owner_valid_reg;
  reg [QUEUE_W-1:0] acc_owner_reg;
  reg [NUM_BEAMS-1:0] acc_mask_reg;
  reg [REFCNT_W-1:0] acc_copies_reg;
  reg acc_marked_reg;

  wire owner_exists = !a_first_reg && acc_owner_valid_reg;

  // Counts, checks and the decision
  wire decide;
  wire admit;
  wire charge;
  wire mark;
  wire [CNT_W-1:0] free_charged_new;
  wire [DROP_W-1:0] reason;
  wire [CNT_W-1:0] arrival_usage;
  wire [CNT_W-1:0] arrival_charged;
  wire [CNT_W-1:0] x_new_usage;
  wire [CNT_W-1:0] x_new_charged;
  wire [CNT_W-1:0] host_read_value;

  mtm_admit_accounts #(
      .QUEUE_W(QUEUE_W),
      .BEAM_W (BEAM_W),
      .BUF_W  (BUF_W),
      .REC_W  (REC_W),
      .ENT_W  (ENT_W),
      .NBUF_W (NBUF_W)
  ) u_accounts (
      .clk             (clk),
      .rst_n           (rst_n),
      .dp_rst          (dp_rst),
      .running         (running),
      .phase           (phase_reg),
      .alpha           (alpha_reg),
      .a_valid         (a_valid_reg),
      .a_beam          (a_queue_reg[QUEUE_W-1:CLASS_W]),
      .a_nbuf          (a_nbuf_reg),
      .a_pseudo        (a_pseudo_reg),
      .a_policed       (a_policed_reg),
      .a_owner_exists  (owner_exists),
      .a_capable       (a_capable_reg),
      .a_word          (a_word_reg),
      .a_average       (a_average_reg),
      .w_below         (w_below),
      .w_above         (w_above),
      .w_select        (w_select),
      .w_ecn           (w_ecn),
      .w_shift         (w_shift),
      .x_valid         (x_valid_reg),
      .x_op            (x_op_reg),
      .x_copy          (x_copy_reg),
      .x_free          (x_free_reg),
      .x_entry         (x_entry_reg),
      .x_same_queue    (x_same_queue_reg),
      .x_word          (x_word_reg),
      .free_pending    (free_pending_reg),
      .free_commit     (free_commit),
      .free_nbuf       (free_nbuf_reg),
      .free_word       (ram_rdata[COUNTS_W-1:CHARGED_LSB]),
      .free_arrival    (a_valid_reg && (a_queue_reg == free_owner_reg)),
      .free_charged_new(free_charged_new),
      .rel_beam        (rel_queue_reg[QUEUE_W-1:CLASS_W]),
      .rel_nbuf        (rel_nbuf_reg),
      .host_table      (host_table_reg),
      .host_write      (host_write_reg),
      .host_field      (host_field_reg),
      .host_index      (host_index_reg),
      .host_value      (host_value_reg),
      .host_code       (host_code_reg),
      .entry_free      (entry_free),
      .decide          (decide),
      .admit           (admit),
      .charge          (charge),
      .mark            (mark),
      .draw            (w_draw),
      .reason          (reason),
      .average_new     (average_new),
      .arrival_usage   (arrival_usage),
      .arrival_charged (arrival_charged),
      .x_new_usage     (x_new_usage),
      .x_new_charged   (x_new_charged),
      .host_read_value (host_read_value)
  );

  // Report drops, each copy once, and the statistics events without the policed
  // drops, which intake reports
  reg drop_valid_reg;
  reg [DROP_W-1:0] drop_reason_reg;
  reg ev_valid_reg;
  reg [QUEUE_W-1:0] ev_queue_reg;
  reg [COLOR_W-1:0] ev_color_reg;
  reg [LEN_W-1:0] ev_length_reg;

  always @(posedge clk) begin
    if (!local_rst_n) begin
      drop_valid_reg <= 1'b0;
      ev_valid_reg   <= 1'b0;
    end else begin
      drop_valid_reg <= decide && !admit;
      ev_valid_reg   <= decide && !admit && !(a_pseudo_reg && a_policed_reg);
    end
  end

  always @(posedge clk) begin
    if (decide) begin
      drop_reason_reg <= reason;
      ev_queue_reg    <= a_queue_reg;
      ev_color_reg    <= a_color_reg;
      ev_length_reg   <= a_length_reg;
    end
  end

  assign drop_valid  = drop_valid_reg;
  assign drop_reason = drop_reason_reg;
  assign ev_valid    = ev_valid_reg;
  assign ev_kind     = `MTM_EV_DROP;
  assign ev_reason   = drop_reason_reg;
  assign ev_queue    = ev_queue_reg;
  assign ev_color    = ev_color_reg;
  assign ev_length   = ev_length_reg;

  // Choose what the other slot writes
  wire host_on_ram = (host_code_reg == `MTM_RC_OK) && (host_table_reg == `MTM_TBL_ADMIT_QUEUE);

  reg x_write;
  reg [WORD_W-1:0] x_wmask;
  wire [WORD_W-1:0] x_wdata = {
    {AVG_W{1'b0}},
    host_data_reg[3:0],
    x_quarantine_reg,
    x_flush_reg,
    host_value_reg,
    x_new_charged,
    x_new_usage
  };

  always @(*) begin
    x_write = 1'b0;
    x_wmask = {WORD_W{1'b0}};
    case (x_op_reg)
      OP_RELEASE: begin
        x_write = x_copy_reg || x_free_reg;
        x_wmask = (x_copy_reg ? USAGE_MASK : {WORD_W{1'b0}}) |
            (x_free_reg ? CHARGED_MASK : {WORD_W{1'b0}});
      end
      OP_FLAGS: begin
        x_write = 1'b1;
        x_wmask = FLAGS_MASK;
      end
      default: begin
        x_write = host_on_ram && host_write_reg;
        x_wmask = host_profile ? PROFILE_MASK : RESERVED_MASK;
      end
    endcase
  end

  always @(posedge clk) begin
    if (!local_rst_n) begin
      x_write_reg <= 1'b0;
    end else begin
      x_write_reg <= x_valid_reg && phase_reg[P_DECIDE] && x_write;
    end
  end

  // Commit the other slot
  wire x_commit = x_valid_reg && phase_reg[P_COMMIT] && running;
  wire commit_release = x_commit && (x_op_reg == OP_RELEASE);

  always @(posedge clk) begin
    if (!local_rst_n) begin
      rel_valid_reg <= 1'b0;
    end else if (rel_take) begin
      rel_valid_reg <= !(free_push && !rl_copy);
    end else if (commit_release) begin
      rel_valid_reg <= rel_free_reg && !x_free_reg;
    end
  end

  always @(posedge clk) begin
    if (rel_take) begin
      rel_queue_reg <= rl_queue;
      rel_owner_reg <= rl_owner;
      rel_nbuf_reg  <= buffers_of(rl_length);
      rel_copy_reg  <= rl_copy;
      rel_entry_reg <= rl_entry;
      rel_free_reg  <= rl_free && !free_push;
    end else if (commit_release) begin
      rel_copy_reg  <= 1'b0;
      rel_entry_reg <= 1'b0;
      if (x_free_reg) begin
        rel_free_reg <= 1'b0;
      end
    end
  end

  wire host_extra = host_config_table || ((host_table_reg == `MTM_TBL_ADMIT_QUEUE) &&
      (host_field_reg >= `MTM_FLD_AQ_PROFILE));

  // Answer the host
  always @(posedge clk) begin
    if (!rst_n) begin
      host_rsp_valid_reg <= 1'b0;
      host_rsp_code_reg  <= `MTM_RC_OK;
    end else begin
      host_rsp_valid_reg <= 1'b0;
      if (dp_rst) begin
        host_rsp_valid_reg <= host_busy_reg && !host_rsp_valid_reg;
        host_rsp_code_reg  <= `MTM_RC_BUSY;
      end else if (host_init_reply_reg) begin
        host_rsp_valid_reg <= 1'b1;
        host_rsp_code_reg  <= `MTM_RC_BUSY;
      end else if (x_commit && (x_op_reg == OP_HOST)) begin
        host_rsp_valid_reg <= 1'b1;
        host_rsp_code_reg  <= host_code_reg;
      end
    end
  end

  assign host_rsp_valid = host_rsp_valid_reg;
  assign host_rsp_code  = host_rsp_code_reg;
  wire host_rsp_has_data = (host_rsp_code_reg == `MTM_RC_OK) && !host_write_reg;
  wire [31:0] host_rsp_word = host_extra ? host_data_reg : {{(32 - CNT_W) {1'b0}}, host_read_value};

  assign host_rsp_data = {32'd0, host_rsp_has_data ? host_rsp_word : 32'd0};

  // Drive the admit queue RAM: the arrival reads in cycle 0 and writes in cycle 4,
  // the other slot reads in cycle 1 and writes in cycle 5, and the copy a frame
  // ahead reads in cycle 2
  wire [WORD_W-1:0] arrival_mask = AVERAGE_MASK | (admit ? USAGE_MASK : {WORD_W{1'b0}}) |
      (charge ? CHARGED_MASK : {WORD_W{1'b0}});

  reg ram_en;
  reg ram_we;
  reg [QUEUE_W-1:0] ram_addr;
  reg [WORD_W-1:0] ram_wdata;
  reg [WORD_W-1:0] ram_wmask;

  always @(*) begin
    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = e_queue;
    ram_wdata = {WORD_W{1'b0}};
    ram_wmask = {WORD_W{1'b0}};
    if (init_active_reg) begin
      ram_en    = !dp_rst;
      ram_we    = 1'b1;
      ram_addr  = init_index_reg;
      ram_wmask = init_full_reg ? ALL_MASK : ~SETTINGS_MASK;
    end else if (at_arrival) begin
      ram_en = arrival_take;
    end else if (at_other) begin
      ram_en   = grant_host || grant_release;
      ram_addr = other_addr;
    end else if (running && phase_reg[P_CAPTURE]) begin
      ram_en = e_valid;
    end else if (running && phase_reg[P_CHECK]) begin
      ram_en    = free_start || free_commit;
      ram_we    = free_commit;
      ram_addr  = free_commit ? free_owner_reg : free_head_owner;
      ram_wdata[CHARGED_LSB+:CNT_W] = free_charged_new;
      ram_wmask = CHARGED_MASK;
    end else if (running && phase_reg[P_DECIDE]) begin
      ram_en    = decide && !a_pseudo_reg;
      ram_we    = 1'b1;
      ram_addr  = a_queue_reg;
      ram_wdata[USAGE_LSB+:CNT_W] = arrival_usage;
      ram_wdata[CHARGED_LSB+:CNT_W] = arrival_charged;
      ram_wdata[AVERAGE_LSB+:AVG_W] = average_new;
      ram_wmask = arrival_mask;
    end else if (running && phase_reg[P_COMMIT]) begin
      ram_en    = x_write_reg;
      ram_we    = 1'b1;
      ram_addr  = x_addr_reg;
      ram_wdata = x_wdata;
      ram_wmask = x_wmask;
    end
  end

  mtm_ram_sp #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(WORD_W)
  ) u_queue_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .wmask(ram_wmask),
      .rdata(ram_rdata)
  );

  // Gather the copies of a packet. The last copy's decision completes it.
  wire [NUM_BEAMS-1:0] a_beam_bit = {{(NUM_BEAMS - 1) {1'b0}}, 1'b1} <<
      a_queue_reg[QUEUE_W-1:CLASS_W];
  wire base_owner_valid = !a_first_reg && acc_owner_valid_reg;
  wire [NUM_BEAMS-1:0] base_mask = a_first_reg ? {NUM_BEAMS{1'b0}} : acc_mask_reg;
  wire [REFCNT_W-1:0] base_copies = a_first_reg ? {REFCNT_W{1'b0}} : acc_copies_reg;
  wire base_marked = !a_first_reg && acc_marked_reg;

  wire packet_owner_valid = base_owner_valid || admit;
  wire [QUEUE_W-1:0] packet_owner = base_owner_valid ? acc_owner_reg : a_queue_reg;
  wire [NUM_BEAMS-1:0] packet_mask = base_mask | (admit ? a_beam_bit : {NUM_BEAMS{1'b0}});
  wire [REFCNT_W-1:0] packet_copies = base_copies + {{(REFCNT_W - 1) {1'b0}}, admit};
  wire packet_marked = base_marked || mark;

  always @(posedge clk) begin
    if (!local_rst_n) begin
      acc_owner_valid_reg <= 1'b0;
    end else if (decide) begin
      acc_owner_valid_reg <= packet_owner_valid;
    end
  end

  always @(posedge clk) begin
    if (decide) begin
      acc_owner_reg  <= packet_owner;
      acc_mask_reg   <= packet_mask;
      acc_copies_reg <= packet_copies;
      acc_marked_reg <= packet_marked;
    end
  end

  // Queue packet decisions in packet order
  wire decision_valid;
  wire decision_pop;
  wire [DECISION_W-1:0] decision_data;

  mtm_fifo #(
      .WIDTH(DECISION_W),
      .DEPTH(DECISION_DEPTH)
  ) u_decision_fifo (
      .clk(clk),
      .rst_n(local_rst_n),
      .s_valid(decide && a_last_reg),
      .s_ready(decision_space),
      .s_data({
        packet_owner_valid,
        packet_marked,
        packet_marked && a_rewrite4_reg,
        packet_marked && a_rewrite6_reg,
        packet_owner,
        packet_mask,
        packet_copies,
        a_length_reg,
        a_color_reg
      }),
      .m_valid(decision_valid),
      .m_ready(decision_pop),
      .m_data(decision_data),
      .count()
  );

  wire decision_admit;
  wire decision_marked;
  wire decision_rewrite4;
  wire decision_rewrite6;
  wire [QUEUE_W-1:0] decision_owner;
  wire [NUM_BEAMS-1:0] decision_mask;
  wire [REFCNT_W-1:0] decision_copies;
  wire [LEN_W-1:0] decision_length;
  wire [COLOR_W-1:0] decision_color;

  assign {decision_admit, decision_marked, decision_rewrite4, decision_rewrite6, decision_owner,
          decision_mask, decision_copies, decision_length, decision_color} = decision_data;

  reg beat_first_reg;

  // Mark the first beat on its way out. For IPv4 only the two ECN bits of byte 1 rise,
  // by 3 - ECN, so the equation of RFC 1624 reduces to one end-around add.
  wire [15:0] checksum_old = {ib_data[87:80], ib_data[95:88]};
  wire [1:0] ecn_raise = 2'd3 - ib_data[9:8];
  wire [16:0] checksum_sum = {1'b0, ~checksum_old} + {15'd0, ecn_raise};
  wire [15:0] checksum_fold = checksum_sum[15:0] + {15'd0, checksum_sum[16]};
  wire [15:0] checksum_new = ~checksum_fold;

  reg [DATA_W-1:0] beat_data;

  always @(*) begin
    beat_data = ib_data;
    if (beat_first_reg && decision_rewrite4) begin
      beat_data[9:8]   = 2'b11;
      beat_data[87:80] = checksum_new[15:8];
      beat_data[95:88] = checksum_new[7:0];
    end else if (beat_first_reg && decision_rewrite6) begin
      beat_data[13:12] = 2'b11;
    end
  end

  // Join decisions to beats
  reg pk_valid_reg;
  reg [DATA_W-1:0] pk_data_reg;
  reg [KEEP_W-1:0] pk_keep_reg;
  reg pk_last_reg;
  reg pk_len_error_reg;
  reg pk_first_reg;
  reg [QUEUE_W-1:0] pk_owner_reg;
  reg [NUM_BEAMS-1:0] pk_mask_reg;
  reg [REFCNT_W-1:0] pk_copies_reg;
  reg pk_marked_reg;
  reg [LEN_W-1:0] pk_length_reg;
  reg [COLOR_W-1:0] pk_color_reg;

  wire pk_space = !pk_valid_reg || pk_ready;
  assign ib_ready = local_rst_n && decision_valid && (!decision_admit || pk_space);

  wire beat_take = ib_valid && ib_ready;
  wire pk_load = beat_take && decision_admit;
  assign decision_pop = beat_take && ib_last;

  always @(posedge clk) begin
    if (!local_rst_n) begin
      pk_valid_reg   <= 1'b0;
      beat_first_reg <= 1'b1;
    end else begin
      if (pk_load) begin
        pk_valid_reg <= 1'b1;
      end else if (pk_ready) begin
        pk_valid_reg <= 1'b0;
      end
      if (beat_take) begin
        beat_first_reg <= ib_last;
      end
    end
  end

  always @(posedge clk) begin
    if (pk_load) begin
      pk_data_reg      <= beat_data;
      pk_keep_reg      <= ib_keep;
      pk_last_reg      <= ib_last;
      pk_len_error_reg <= ib_len_error;
      pk_first_reg     <= beat_first_reg;
      pk_owner_reg     <= decision_owner;
      pk_mask_reg      <= decision_mask;
      pk_copies_reg    <= decision_copies;
      pk_marked_reg    <= decision_marked;
      pk_length_reg    <= decision_length;
      pk_color_reg     <= decision_color;
    end
  end

  assign pk_valid = pk_valid_reg;
  assign pk_data = pk_data_reg;
  assign pk_keep = pk_keep_reg;
  assign pk_last = pk_last_reg;
  assign pk_len_error = pk_len_error_reg;
  assign pk_first = pk_first_reg;
  assign pk_class = pk_owner_reg[CLASS_W-1:0];
  assign pk_copy_mask = pk_mask_reg;
  assign pk_copies = pk_copies_reg;
  assign pk_owner = pk_owner_reg;
  assign pk_marked = pk_marked_reg;
  assign pk_length = pk_length_reg;
  assign pk_color = pk_color_reg;

endmodule
