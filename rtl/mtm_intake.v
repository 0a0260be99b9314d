// Malaga-TM packet intake

`include "mtm_defs.vh"

module mtm_intake #(
    parameter QUEUE_W   = `MTM_QUEUE_W,
    parameter BEAM_W    = `MTM_BEAM_W,
    parameter POLICER_W = `MTM_POLICER_W,
    parameter GROUP_W   = `MTM_GROUP_W
) (
    input  wire clk,
    input  wire rst_n,
    input  wire dp_rst,
    input  wire accept_enable,
    output wire init_done,

    input  wire                       s_axis_tvalid,
    output wire                       s_axis_tready,
    input  wire [    `MTM_DATA_W-1:0] s_axis_tdata,
    input  wire [    `MTM_KEEP_W-1:0] s_axis_tkeep,
    input  wire                       s_axis_tlast,
    input  wire [`MTM_TUSER_IN_W-1:0] s_axis_tuser,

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

    output wire                   ib_valid,
    input  wire                   ib_ready,
    output wire [`MTM_DATA_W-1:0] ib_data,
    output wire [`MTM_KEEP_W-1:0] ib_keep,
    output wire                   ib_last,
    output wire                   ib_len_error,

    output wire meta_error,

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

  localparam CLASS_W = QUEUE_W - BEAM_W;
  localparam DATA_W = `MTM_DATA_W;
  localparam KEEP_W = `MTM_KEEP_W;
  localparam LEN_W = `MTM_LEN_W;
  localparam COLOR_W = `MTM_COLOR_W;
  localparam TU_QUEUE_W = `MTM_TU_QUEUE_MSB - `MTM_TU_QUEUE_LSB + 1;
  localparam TU_BEAM_W = `MTM_TU_BEAM_MSB - `MTM_TU_BEAM_LSB + 1;
  localparam [LEN_W-1:0] MAX_LENGTH = `MTM_MAX_PKT;
  localparam [LEN_W-1:0] BEAT_BYTES = `MTM_BEAT_BYTES;
  localparam LANE_COUNT_W = 5;
  localparam [TU_QUEUE_W-1:0] QUEUE_FIELD_MASK = (1 << QUEUE_W) - 1;
  localparam [TU_BEAM_W-1:0] BEAM_FIELD_MASK = (1 << BEAM_W) - 1;
  localparam TU_POLICER_W = `MTM_TU_POLICER_MSB - `MTM_TU_POLICER_LSB + 1;
  localparam [TU_POLICER_W-1:0] POLICER_FIELD_MASK = (1 << POLICER_W) - 1;

  localparam BUF_DEPTH = 64;
  localparam BUF_ADDR_W = 6;
  localparam BUF_COUNT_W = 7;
  localparam [BUF_COUNT_W-1:0] BUF_FULL = BUF_DEPTH;
  localparam WORD_W = DATA_W + KEEP_W + 2;
  localparam OUT_DEPTH = 3;
  localparam OUT_COUNT_W = 2;
  localparam [OUT_COUNT_W:0] OUT_LIMIT = OUT_DEPTH;

  localparam GAP_W = 3;
  localparam [GAP_W-1:0] START_GAP_LAST = 3'd5;

  localparam [3:0] IP_VERSION_4 = 4'd4;
  localparam [3:0] IP_VERSION_6 = 4'd6;

  // Lanes below the byte count, so a contiguous TKEEP is compared without a count
  function [KEEP_W-1:0] lanes_below;
    input [LANE_COUNT_W-1:0] count;
    integer lane;
    begin
      lanes_below = {KEEP_W{1'b0}};
      for (lane = 0; lane < KEEP_W; lane = lane + 1) begin
        lanes_below[lane] = (lane < count);
      end
    end
  endfunction

  wire local_rst_n = rst_n && !dp_rst;

  // Acceptance state
  reg in_packet_reg;
  reg orphan_reg;
  reg [GAP_W-1:0] start_gap_reg;
  reg [BUF_COUNT_W-1:0] reserved_reg;
  wire hdr_space;

  // Input register
  reg s1_valid_reg;
  reg s1_first_reg;
  reg [DATA_W-1:0] s1_data_reg;
  reg [KEEP_W-1:0] s1_keep_reg;
  reg s1_last_reg;
  reg [TU_QUEUE_W-1:0] s1_queue_reg;
  reg [TU_BEAM_W-1:0] s1_beam_reg;
  reg s1_mcast_reg;
  reg [GROUP_W-1:0] s1_group_reg;
  reg [COLOR_W-1:0] s1_color_reg;
  reg [LEN_W-1:0] s1_length_reg;
  reg s1_police_reg;
  reg [TU_POLICER_W-1:0] s1_policer_reg;

  // Packet check state
  reg [LEN_W-1:0] remaining_reg;
  reg len_error_reg;
  reg discard_reg;
  reg meta_error_reg;

  // Buffer pointers
  reg [BUF_ADDR_W-1:0] wr_ptr_reg;
  reg [BUF_ADDR_W-1:0] rd_ptr_reg;
  reg [BUF_COUNT_W-1:0] stored_reg;
  reg rd_pending_reg;
  wire [WORD_W-1:0] rd_data;
  wire [OUT_COUNT_W-1:0] out_count;

  // Decide acceptance
  wire buffer_full = (reserved_reg == BUF_FULL);
  wire start_allowed = accept_enable && init_done && hdr_space && !buffer_full &&
      (start_gap_reg == START_GAP_LAST);
  wire continue_allowed = orphan_reg ? accept_enable : !buffer_full;

  wire stage_open = in_packet_reg ? continue_allowed : start_allowed;

  assign s_axis_tready = rst_n && stage_open;

  wire accept = s_axis_tvalid && s_axis_tready;
  wire accept_first = accept && !in_packet_reg;
  wire in_packet_next = accept ? !s_axis_tlast : in_packet_reg;
  wire capture = accept && !orphan_reg && !dp_rst;

  // Check the first beat
  wire [TU_QUEUE_W-1:0] first_queue = s1_queue_reg;
  wire [TU_BEAM_W-1:0] first_beam = s1_beam_reg;
  wire length_bad = (s1_length_reg == {LEN_W{1'b0}}) || (s1_length_reg > MAX_LENGTH);
  wire color_bad = (s1_color_reg == 2'd3);
  wire queue_range_bad = (first_queue & ~QUEUE_FIELD_MASK) != {TU_QUEUE_W{1'b0}};
  wire beam_range_bad = (first_beam & ~BEAM_FIELD_MASK) != {TU_BEAM_W{1'b0}};
  wire policer_range_bad = s1_police_reg &&
      ((s1_policer_reg & ~POLICER_FIELD_MASK) != {TU_POLICER_W{1'b0}});
  wire beam_mismatch = !s1_mcast_reg && (first_queue[QUEUE_W-1:CLASS_W] != first_beam[BEAM_W-1:0]);

  wire keep_contiguous = s1_keep_reg[0] &&
      ((s1_keep_reg[KEEP_W-1:1] & ~s1_keep_reg[KEEP_W-2:0]) == {(KEEP_W - 1) {1'b0}});
  wire keep_bad = !keep_contiguous || (!s1_last_reg && !(&s1_keep_reg));
  wire first_bad = length_bad || color_bad || queue_range_bad ||
      beam_range_bad || policer_range_bad || beam_mismatch || keep_bad;

  // Count bytes against the TUSER length
  wire [LEN_W-1:0] remaining = s1_first_reg ? s1_length_reg : remaining_reg;
  wire remaining_short = (remaining <= BEAT_BYTES);
  wire [LEN_W-1:0] remaining_after = remaining_short ? {LEN_W{1'b0}} : remaining - BEAT_BYTES;
  wire last_mismatch = !remaining_short || (s1_keep_reg != lanes_below(
      remaining[LANE_COUNT_W-1:0]
  ));
  wire beat_error = keep_bad || (s1_last_reg && last_mismatch);
  wire len_error = beat_error || (!s1_first_reg && len_error_reg);

  wire discard = s1_first_reg ? first_bad : discard_reg;
  wire write_beat = s1_valid_reg && !discard;
  wire push_header = s1_valid_reg && s1_first_reg && !first_bad;

  // Track the source's packet boundaries and the start spacing
  always @(posedge clk) begin
    if (!rst_n) begin
      in_packet_reg <= 1'b0;
      orphan_reg    <= 1'b0;
      start_gap_reg <= START_GAP_LAST;
    end else begin
      in_packet_reg <= in_packet_next;

      // A packet cut by dp_rst is taken to its end and dropped
      if (dp_rst) begin
        orphan_reg <= in_packet_next;
      end else if (accept && s_axis_tlast) begin
        orphan_reg <= 1'b0;
      end

      if (accept_first) begin
        start_gap_reg <= {GAP_W{1'b0}};
      end else if (start_gap_reg != START_GAP_LAST) begin
        start_gap_reg <= start_gap_reg + 1'b1;
      end
    end
  end

  // Register the accepted beat
  always @(posedge clk) begin
    if (!local_rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= capture;
    end
  end

  // Load the beat fields whenever the stage is open, which keeps TVALID and rst_n off their
  // enables. Nothing reads them while s1_valid_reg is low.
  always @(posedge clk) begin
    if (stage_open) begin
      s1_first_reg <= !in_packet_reg;
      s1_data_reg <= s_axis_tdata;
      s1_keep_reg <= s_axis_tkeep;
      s1_last_reg <= s_axis_tlast;
      s1_queue_reg <= s_axis_tuser[`MTM_TU_QUEUE_MSB:`MTM_TU_QUEUE_LSB];
      s1_beam_reg <= s_axis_tuser[`MTM_TU_BEAM_MSB:`MTM_TU_BEAM_LSB];
      s1_mcast_reg <= s_axis_tuser[`MTM_TU_MCAST];
      s1_group_reg <= s_axis_tuser[`MTM_TU_GROUP_LSB+:GROUP_W];
      s1_color_reg <= s_axis_tuser[`MTM_TU_COLOR_MSB:`MTM_TU_COLOR_LSB];
      s1_length_reg <= s_axis_tuser[`MTM_TU_LEN_MSB:`MTM_TU_LEN_LSB];
      s1_police_reg <= s_axis_tuser[`MTM_TU_POLICE_EN];
      s1_policer_reg <= s_axis_tuser[`MTM_TU_POLICER_MSB:`MTM_TU_POLICER_LSB];
    end
  end

  // Carry the packet checks from beat to beat
  always @(posedge clk) begin
    if (!local_rst_n) begin
      remaining_reg  <= {LEN_W{1'b0}};
      len_error_reg  <= 1'b0;
      discard_reg    <= 1'b0;
      meta_error_reg <= 1'b0;
    end else begin
      if (s1_valid_reg) begin
        remaining_reg <= remaining_after;
        len_error_reg <= len_error;
        discard_reg   <= discard;
      end
      meta_error_reg <= s1_valid_reg && s1_first_reg && first_bad;
    end
  end

  assign meta_error = meta_error_reg;

  // Count reserved and stored slots
  wire rd_en = (stored_reg != {BUF_COUNT_W{1'b0}}) &&
      ({1'b0, out_count} + {{OUT_COUNT_W{1'b0}}, rd_pending_reg} < OUT_LIMIT);
  wire release_slot = s1_valid_reg && discard;

  always @(posedge clk) begin
    if (!local_rst_n) begin
      reserved_reg   <= {BUF_COUNT_W{1'b0}};
      stored_reg     <= {BUF_COUNT_W{1'b0}};
      wr_ptr_reg     <= {BUF_ADDR_W{1'b0}};
      rd_ptr_reg     <= {BUF_ADDR_W{1'b0}};
      rd_pending_reg <= 1'b0;
    end else begin
      reserved_reg <= reserved_reg + {{(BUF_COUNT_W - 1) {1'b0}}, capture}
          - {{(BUF_COUNT_W - 1) {1'b0}}, rd_en} - {{(BUF_COUNT_W - 1) {1'b0}}, release_slot};
      stored_reg <= stored_reg + {{(BUF_COUNT_W - 1) {1'b0}}, write_beat}
          - {{(BUF_COUNT_W - 1) {1'b0}}, rd_en};
      if (write_beat) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (rd_en) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      rd_pending_reg <= rd_en;
    end
  end

  mtm_ram_2p #(
      .DEPTH(BUF_DEPTH),
      .WIDTH(WORD_W)
  ) u_buffer (
      .clk    (clk),
      .wr_en  (write_beat),
      .wr_addr(wr_ptr_reg),
      .wr_data({s1_last_reg && len_error, s1_last_reg, s1_keep_reg, s1_data_reg}),
      .rd_en  (rd_en),
      .rd_addr(rd_ptr_reg),
      .rd_data(rd_data)
  );

  // Stage beats for the output
  wire [WORD_W-1:0] out_word;

  mtm_fifo #(
      .WIDTH(WORD_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk    (clk),
      .rst_n  (local_rst_n),
      .s_valid(rd_pending_reg),
      .s_ready(),
      .s_data (rd_data),
      .m_valid(ib_valid),
      .m_ready(ib_ready),
      .m_data (out_word),
      .count  (out_count)
  );

  assign ib_data      = out_word[DATA_W-1:0];
  assign ib_keep      = out_word[DATA_W+:KEEP_W];
  assign ib_last      = out_word[DATA_W+KEEP_W];
  assign ib_len_error = out_word[DATA_W+KEEP_W+1];

  // Build the header from the first beat
  wire [3:0] ip_version = s1_data_reg[7:4];
  wire [1:0] ecn_field = !s1_keep_reg[1] ? 2'd0 :
      (ip_version == IP_VERSION_4) ? s1_data_reg[9:8] :
      (ip_version == IP_VERSION_6) ? s1_data_reg[13:12] : 2'd0;

  // Police the header and queue it for admit
  mtm_intake_policer #(
      .QUEUE_W  (QUEUE_W),
      .BEAM_W   (BEAM_W),
      .POLICER_W(POLICER_W),
      .GROUP_W  (GROUP_W)
  ) u_policer (
      .clk            (clk),
      .rst_n          (rst_n),
      .dp_rst         (dp_rst),
      .init_done      (init_done),
      .push_valid     (push_header),
      .push_space     (hdr_space),
      .push_queue     (first_queue[QUEUE_W-1:0]),
      .push_beam      (first_beam[BEAM_W-1:0]),
      .push_mcast     (s1_mcast_reg),
      .push_group     (s1_group_reg),
      .push_color     (s1_color_reg),
      .push_length    (s1_length_reg),
      .push_ip_version(ip_version),
      .push_ecn       (ecn_field),
      .push_police    (s1_police_reg),
      .push_policer   (s1_policer_reg[POLICER_W-1:0]),
      .hdr_valid      (hdr_valid),
      .hdr_ready      (hdr_ready),
      .hdr_queue      (hdr_queue),
      .hdr_beam       (hdr_beam),
      .hdr_mcast      (hdr_mcast),
      .hdr_group      (hdr_group),
      .hdr_color      (hdr_color),
      .hdr_length     (hdr_length),
      .hdr_policed    (hdr_policed),
      .hdr_ip_version (hdr_ip_version),
      .hdr_ecn        (hdr_ecn),
      .host_req_valid (host_req_valid),
      .host_req_ready (host_req_ready),
      .host_req_table (host_req_table),
      .host_req_op    (host_req_op),
      .host_req_field (host_req_field),
      .host_req_index (host_req_index),
      .host_req_data  (host_req_data),
      .host_rsp_valid (host_rsp_valid),
      .host_rsp_code  (host_rsp_code),
      .host_rsp_data  (host_rsp_data),
      .ev_valid       (ev_valid),
      .ev_kind        (ev_kind),
      .ev_reason      (ev_reason),
      .ev_queue       (ev_queue),
      .ev_color       (ev_color),
      .ev_length      (ev_length)
  );

endmodule
