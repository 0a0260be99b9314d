// Malaga-TM reader

`include "mtm_defs.vh"

module mtm_deq #(
    parameter QUEUE_W = `MTM_QUEUE_W,
    parameter BEAM_W  = `MTM_BEAM_W,
    parameter BUF_W   = `MTM_BUF_W,
    parameter REC_W   = `MTM_REC_W,
    parameter EVENT_SLOTS = 16
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   dp_rst,
    input  wire                   dp_stop,
    output wire                   idle,
    input  wire [            8:0] cfg_buffer_base,
    input  wire [`MTM_TIME_W-1:0] cfg_age_limit,
    input  wire [`MTM_TIME_W-1:0] time_now,

    input  wire                  pc_valid,
    output wire                  pc_ready,
    input  wire [   QUEUE_W-1:0] pc_queue,
    input  wire [     REC_W-1:0] pc_record,
    input  wire [`MTM_LEN_W-1:0] pc_length,

    output wire                    rr_req_valid,
    input  wire                    rr_req_ready,
    output wire [       REC_W-1:0] rr_req_record,
    input  wire                    rr_rsp_valid,
    input  wire [       BUF_W-1:0] rr_rsp_head,
    input  wire [  `MTM_LEN_W-1:0] rr_rsp_length,
    input  wire [ `MTM_TIME_W-1:0] rr_rsp_time,
    input  wire                    rr_rsp_aged,
    input  wire [`MTM_COLOR_W-1:0] rr_rsp_color,
    input  wire                    rr_rsp_error,

    output wire               dd_valid,
    input  wire               dd_ready,
    output wire [  REC_W-1:0] dd_record,
    output wire [QUEUE_W-1:0] dd_queue,
    output wire [`MTM_LEN_W-1:0] dd_length,
    output wire [  BUF_W-1:0] dd_tail,
    output wire               dd_tail_valid,
    output wire               dd_poison,

    output wire             nb_req_valid,
    input  wire             nb_req_ready,
    output wire [BUF_W-1:0] nb_req_buffer,
    input  wire             nb_rsp_valid,
    input  wire [BUF_W-1:0] nb_rsp_next,
    input  wire             nb_rsp_error,

    output wire                      read_error_valid,
    output wire [`MTM_ERR_RAM_W-1:0] read_error_ram,
    output wire [              15:0] read_error_index,
    output wire [       QUEUE_W-1:0] read_error_queue,

    output wire                       m_axi_arvalid,
    input  wire                       m_axi_arready,
    output wire [  `MTM_AXI_ID_W-1:0] m_axi_arid,
    output wire [`MTM_AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [                7:0] m_axi_arlen,
    output wire [                2:0] m_axi_arsize,
    output wire [                1:0] m_axi_arburst,
    input  wire                       m_axi_rvalid,
    output wire                       m_axi_rready,
    input  wire [  `MTM_AXI_ID_W-1:0] m_axi_rid,
    input  wire [    `MTM_DATA_W-1:0] m_axi_rdata,
    input  wire [                1:0] m_axi_rresp,
    input  wire                       m_axi_rlast,

    output wire                        m_axis_tvalid,
    input  wire                        m_axis_tready,
    output wire [     `MTM_DATA_W-1:0] m_axis_tdata,
    output wire [     `MTM_KEEP_W-1:0] m_axis_tkeep,
    output wire                        m_axis_tlast,
    output wire [    `MTM_TDEST_W-1:0] m_axis_tdest,
    output wire [`MTM_TUSER_OUT_W-1:0] m_axis_tuser,

    output wire              ob_valid,
    output wire [BEAM_W-1:0] ob_beam,
    output wire [       4:0] ob_bytes,

    output wire                  sc_valid,
    output wire [    BEAM_W-1:0] sc_beam,
    output wire [`MTM_LEN_W-1:0] sc_length,
    output wire [`MTM_LEN_W-1:0] sc_sent,
    input  wire [`MTM_CHARGE_FREE_W-1:0] ch_free_count,

    output wire                   ev_valid,
    output wire [  `MTM_EV_W-1:0] ev_kind,
    output wire [`MTM_DROP_W-1:0] ev_reason,
    output wire [    QUEUE_W-1:0] ev_queue,
    output wire [            1:0] ev_color,
    output wire [ `MTM_LEN_W-1:0] ev_length,
    input  wire                   ev_free
);

  localparam LEN_W = `MTM_LEN_W;
  localparam TIME_W = `MTM_TIME_W;
  localparam DATA_W = `MTM_DATA_W;
  localparam BEATS_W = LEN_W - 4;
  localparam SLOT_W = 5;
  localparam SLOTS = 1 << SLOT_W;
  localparam STAGE_W = 8;
  localparam STAGE_DEPTH = 1 << STAGE_W;
  localparam TRACK_DEPTH = 32;
  localparam ABORT_DEPTH = 4;
  localparam ABORT_COUNT_W = 3;
  localparam [ABORT_COUNT_W-1:0] ABORT_ROOM_COUNT = ABORT_DEPTH - 2;
  localparam PEND_DEPTH = 4;
  localparam PEND_COUNT_W = 3;
  localparam PEND_DATA_W = QUEUE_W + REC_W + LEN_W;
  localparam REC_DATA_W = BUF_W + `MTM_COLOR_W + 2;
  localparam TRACK_DATA_W = 7;

  localparam [1:0] KIND_NORMAL = 2'd0;
  localparam [1:0] KIND_AGE = 2'd1;
  localparam [1:0] KIND_ERROR = 2'd2;

  wire                    clear = !rst_n || dp_rst;
  wire                    fifo_rst_n = !clear;

  // Record reads
  reg                     rr_req_valid_reg;
  reg  [       REC_W-1:0] rr_req_record_reg;
  reg  [PEND_COUNT_W-1:0] rr_wait_reg;
  reg                     pend_push_reg;
  reg  [     QUEUE_W-1:0] pend_queue_reg;
  reg  [       LEN_W-1:0] pend_length_reg;
  reg                     rsp_valid_reg;
  reg  [       BUF_W-1:0] rsp_head_reg;
  reg  [      TIME_W-1:0] rsp_time_reg;
  reg                     rsp_aged_reg;
  reg  [`MTM_COLOR_W-1:0] rsp_color_reg;
  reg                     rsp_error_reg;

  wire                    pend_s_ready;
  wire                    pend_m_valid;
  wire [ PEND_DATA_W-1:0] pend_m_data;
  wire                    rec_s_ready;
  wire                    rec_m_valid;
  wire [  REC_DATA_W-1:0] rec_m_data;
  wire                    take;
  wire [PEND_COUNT_W-1:0] pend_count;
  wire [PEND_COUNT_W-1:0] rec_count;

  // A copy is taken at most every two cycles, so the copy registered for the pending
  // FIFO has been pushed before the next one is taken
  assign pc_ready = !rr_req_valid_reg && pend_s_ready && !dp_stop;
  wire pc_fire = pc_valid && pc_ready;
  wire rr_req_fire = rr_req_valid_reg && rr_req_ready;
  wire rr_rsp_take = rr_rsp_valid && (rr_wait_reg != {PEND_COUNT_W{1'b0}});

  always @(posedge clk) begin
    if (clear) begin
      rr_req_valid_reg <= 1'b0;
      pend_push_reg    <= 1'b0;
    end else begin
      pend_push_reg <= pc_fire;
      if (pc_fire) begin
        rr_req_valid_reg <= 1'b1;
      end else if (rr_req_ready) begin
        rr_req_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (pc_fire) begin
      rr_req_record_reg <= pc_record;
      pend_queue_reg    <= pc_queue;
      pend_length_reg   <= pc_length;
    end
  end

  // Count reads in flight, so that a late response after dp_rst is dropped
  always @(posedge clk) begin
    if (clear) begin
      rr_wait_reg <= {PEND_COUNT_W{1'b0}};
    end else if (rr_req_fire && !rr_rsp_take) begin
      rr_wait_reg <= rr_wait_reg + 1'b1;
    end else if (!rr_req_fire && rr_rsp_take) begin
      rr_wait_reg <= rr_wait_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (clear) begin
      rsp_valid_reg <= 1'b0;
    end else begin
      rsp_valid_reg <= rr_rsp_take;
    end
  end

  always @(posedge clk) begin
    if (rr_rsp_take) begin
      rsp_head_reg  <= rr_rsp_head;
      rsp_time_reg  <= rr_rsp_time;
      rsp_aged_reg  <= rr_rsp_aged;
      rsp_color_reg <= rr_rsp_color;
      rsp_error_reg <= rr_rsp_error;
    end
  end

  assign rr_req_valid  = rr_req_valid_reg;
  assign rr_req_record = rr_req_record_reg;

  // Age check on the registered record
  // AGE_LIMIT 0 turns the check off, also for a record that the scrub has marked aged.
  wire [TIME_W-1:0] rsp_age = time_now - rsp_time_reg;
  wire age_check_on = cfg_age_limit != {TIME_W{1'b0}};
  wire rsp_too_old = age_check_on && (rsp_aged_reg || (rsp_age >= cfg_age_limit));
  wire [1:0] rsp_kind = rsp_error_reg ? KIND_ERROR : (rsp_too_old ? KIND_AGE : KIND_NORMAL);

  // Pop both FIFOs during dp_rst as well, so that their entries leave through the read
  // side instead of vanishing under a stalled output.
  wire record_pop = take || dp_rst;

  // Copies waiting for their record, with the length less one
  wire [LEN_W-1:0] pend_len_m1 = pend_length_reg - 1'b1;

  mtm_fifo #(
      .WIDTH(PEND_DATA_W),
      .DEPTH(PEND_DEPTH)
  ) u_pend_fifo (
      .clk    (clk),
      .rst_n  (fifo_rst_n),
      .s_valid(pend_push_reg),
      .s_ready(pend_s_ready),
      .s_data ({pend_queue_reg, rr_req_record_reg, pend_len_m1}),
      .m_valid(pend_m_valid),
      .m_ready(record_pop),
      .m_data (pend_m_data),
      .count  (pend_count)
  );

  // Records in copy order; never fuller than the pending FIFO
  mtm_fifo #(
      .WIDTH(REC_DATA_W),
      .DEPTH(PEND_DEPTH)
  ) u_rec_fifo (
      .clk    (clk),
      .rst_n  (fifo_rst_n),
      .s_valid(rsp_valid_reg),
      .s_ready(rec_s_ready),
      .s_data ({rsp_head_reg, rsp_color_reg, rsp_kind}),
      .m_valid(rec_m_valid),
      .m_ready(record_pop),
      .m_data (rec_m_data),
      .count  (rec_count)
  );

  wire [QUEUE_W-1:0] take_queue = pend_m_data[PEND_DATA_W-1-:QUEUE_W];
  wire [REC_W-1:0] take_record = pend_m_data[LEN_W+:REC_W];
  wire [LEN_W-1:0] take_len_m1 = pend_m_data[LEN_W-1:0];
  wire [BUF_W-1:0] take_head = rec_m_data[REC_DATA_W-1-:BUF_W];
  wire [`MTM_COLOR_W-1:0] take_color = rec_m_data[2+:`MTM_COLOR_W];
  wire [1:0] take_kind = rec_m_data[1:0];
  wire take_single = (take_len_m1[LEN_W-1:8] == {(LEN_W - 8) {1'b0}});

  // Copy ring. A marker keeps no kind of its own, because its poison bit is set exactly
  // when its record had an error.
  reg [REC_W-1:0] slot_record[0:SLOTS-1];
  reg [QUEUE_W-1:0] slot_queue[0:SLOTS-1];
  reg [`MTM_COLOR_W-1:0] slot_color[0:SLOTS-1];
  reg [LEN_W-1:0] slot_len_m1[0:SLOTS-1];
  reg [SLOTS-1:0] slot_marker;
  reg [BUF_W-1:0] slot_tail[0:SLOTS-1];
  reg [SLOTS-1:0] slot_tail_valid;
  reg [SLOTS-1:0] slot_poison;
  reg [SLOTS-1:0] slot_aborted;

  reg [SLOT_W:0] wr_ptr_reg;
  reg [SLOT_W:0] rd_ptr_reg;
  reg [SLOT_W:0] out_ptr_reg;
  reg [SLOT_W:0] out_next_reg;
  reg [SLOT_W:0] dd_ptr_reg;
  reg [SLOT_W-1:0] walk_slot_reg;

  wire [SLOT_W:0] ring_out_used = wr_ptr_reg - out_ptr_reg;
  wire [SLOT_W:0] ring_dd_used = wr_ptr_reg - dd_ptr_reg;
  wire ring_space = !ring_out_used[SLOT_W] && !ring_dd_used[SLOT_W];
  wire [SLOT_W-1:0] wr_slot = wr_ptr_reg[SLOT_W-1:0];

  // Chain walker and read address channel
  wire walk_active;
  wire track_s_ready;
  wire burst_load;
  wire [3:0] burst_beats_m1;
  wire burst_last;
  wire abort_push;
  wire tail_set;
  wire [BUF_W-1:0] tail_buffer;
  wire link_error;
  wire nb_busy;
  wire [STAGE_W:0] room_release;
  reg discard_reg;

  wire take_marker = (take_kind != KIND_NORMAL);
  assign take = !walk_active && pend_m_valid && rec_m_valid && ring_space && track_s_ready &&
      !dp_stop;

  mtm_deq_reader #(
      .BUF_W  (BUF_W),
      .BEATS_W(BEATS_W),
      .ROOM_W (STAGE_W + 1)
  ) u_reader (
      .clk            (clk),
      .clear          (clear),
      .dp_stop        (dp_stop),
      .cfg_buffer_base(cfg_buffer_base),
      .take_walk      (take && !take_marker),
      .take_head      (take_head),
      .take_beats_m1  (take_len_m1[LEN_W-1:4]),
      .walk_active    (walk_active),
      .track_free     (track_s_ready),
      .burst_load     (burst_load),
      .burst_beats_m1 (burst_beats_m1),
      .burst_last     (burst_last),
      .abort_push     (abort_push),
      .tail_set       (tail_set),
      .tail_buffer    (tail_buffer),
      .link_error     (link_error),
      .room_release   (room_release),
      .discard_release(discard_reg),
      .nb_req_valid   (nb_req_valid),
      .nb_req_ready   (nb_req_ready),
      .nb_req_buffer  (nb_req_buffer),
      .nb_rsp_valid   (nb_rsp_valid),
      .nb_rsp_next    (nb_rsp_next),
      .nb_rsp_error   (nb_rsp_error),
      .nb_busy        (nb_busy),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen)
  );

  assign m_axi_arid    = {`MTM_AXI_ID_W{1'b0}};
  assign m_axi_arsize  = 3'd4;
  assign m_axi_arburst = 2'b01;

  // Choose the tracker entry: marker, abort, beats - 1, last burst of the copy
  reg track_push;
  reg [TRACK_DATA_W-1:0] track_s_data;

  always @(*) begin
    track_push   = 1'b0;
    track_s_data = {TRACK_DATA_W{1'b0}};
    if (take && take_marker) begin
      track_push   = 1'b1;
      track_s_data = {1'b1, 1'b0, 4'd0, 1'b1};
    end else if (burst_load) begin
      track_push   = 1'b1;
      track_s_data = {1'b0, 1'b0, burst_beats_m1, burst_last};
    end else if (abort_push) begin
      track_push   = 1'b1;
      track_s_data = {1'b1, 1'b1, 4'd0, 1'b1};
    end
  end

  // Burst tracker
  // The oldest entry sits in a head register in front of the FIFO, so that RREADY comes
  // from a flop. A push goes straight to the head when the FIFO is empty.
  reg track_head_valid_reg;
  reg [TRACK_DATA_W-1:0] track_head_reg;
  reg track_rready_reg;

  wire track_fifo_valid;
  wire [TRACK_DATA_W-1:0] track_fifo_data;
  wire [4:0] track_count;
  wire track_pop;

  wire track_head_free = !track_head_valid_reg || track_pop;
  wire track_head_fill = track_head_free && track_fifo_valid;
  wire track_bypass = track_push && track_head_free && !track_fifo_valid;
  wire track_head_load = track_head_fill || track_bypass;
  wire [TRACK_DATA_W-1:0] track_head_next = track_fifo_valid ? track_fifo_data : track_s_data;

  mtm_fifo #(
      .WIDTH(TRACK_DATA_W),
      .DEPTH(TRACK_DEPTH - 1)
  ) u_track_fifo (
      .clk    (clk),
      .rst_n  (fifo_rst_n),
      .s_valid(track_push && !track_bypass),
      .s_ready(track_s_ready),
      .s_data (track_s_data),
      .m_valid(track_fifo_valid),
      .m_ready(track_head_fill),
      .m_data (track_fifo_data),
      .count  (track_count)
  );

  // Load the head register and RREADY
  wire abort_room;
  wire track_head_valid_next = track_head_load || (track_head_valid_reg && !track_pop);
  wire [TRACK_DATA_W-1:0] track_head_data_next = track_head_load ? track_head_next : track_head_reg;

  always @(posedge clk) begin
    if (clear) begin
      track_head_valid_reg <= 1'b0;
      track_rready_reg     <= 1'b0;
    end else begin
      track_head_valid_reg <= track_head_valid_next;
      track_rready_reg     <= track_head_valid_next &&
          !track_head_data_next[TRACK_DATA_W-1] && abort_room;
    end
  end

  always @(posedge clk) begin
    if (track_head_load) begin
      track_head_reg <= track_head_data_next;
    end
  end

  wire track_m_valid = track_head_valid_reg;
  wire [TRACK_DATA_W-1:0] track_m_data = track_head_reg;

  wire track_marker = track_m_data[6];
  wire track_abort = track_m_data[5];
  wire [3:0] track_beats_m1 = track_m_data[4:1];
  wire track_last = track_m_data[0];

  // Read data into staging
  reg [3:0] r_beat_reg;
  reg [STAGE_W:0] stage_wr_reg;

  wire [SLOT_W-1:0] r_slot = rd_ptr_reg[SLOT_W-1:0];
  wire r_aborted = slot_aborted[r_slot];
  wire r_marker = track_m_valid && track_marker && (!track_abort || abort_room);
  assign m_axi_rready = track_rready_reg;
  wire r_fire = m_axi_rvalid && m_axi_rready;
  wire r_ok = (m_axi_rresp == `MTM_RESP_OKAY);
  wire r_burst_end = r_fire && (r_beat_reg == track_beats_m1);
  wire copy_read_done = (r_burst_end && track_last) || r_marker;
  wire stage_we = r_fire && r_ok && !r_aborted;
  wire r_discard = r_fire && !stage_we;
  wire r_abort_now = (r_fire && !r_ok && !r_aborted) || (r_marker && track_abort && !r_aborted);
  assign track_pop = r_burst_end || r_marker;

  // Stage ends of aborted copies
  // RREADY is registered, so a beat or an abort marker is taken only while the count of
  // the cycle before leaves room for one more. After dp_stop no stage end is needed, so
  // nothing is held back and a push to a full FIFO is dropped.
  wire abort_s_ready;
  wire abort_m_valid;
  wire [STAGE_W:0] abort_stage_end;
  wire out_skip;
  wire [ABORT_COUNT_W-1:0] abort_count;

  assign abort_room = (abort_count <= ABORT_ROOM_COUNT) || dp_stop;

  mtm_fifo #(
      .WIDTH(STAGE_W + 1),
      .DEPTH(ABORT_DEPTH)
  ) u_abort_fifo (
      .clk    (clk),
      .rst_n  (fifo_rst_n),
      .s_valid(r_abort_now),
      .s_ready(abort_s_ready),
      .s_data (stage_wr_reg),
      .m_valid(abort_m_valid),
      .m_ready(out_skip),
      .m_data (abort_stage_end),
      .count  (abort_count)
  );

  always @(posedge clk) begin
    if (clear) begin
      r_beat_reg   <= 4'd0;
      stage_wr_reg <= {(STAGE_W + 1) {1'b0}};
      discard_reg  <= 1'b0;
    end else begin
      if (r_burst_end) begin
        r_beat_reg <= 4'd0;
      end else if (r_fire) begin
        r_beat_reg <= r_beat_reg + 1'b1;
      end
      if (stage_we) begin
        stage_wr_reg <= stage_wr_reg + 1'b1;
      end
      discard_reg <= r_discard;
    end
  end

  // Output engine on the copy at the output pointer
  wire [SLOT_W-1:0] out_slot = out_ptr_reg[SLOT_W-1:0];
  wire out_close;
  wire out_started;
  wire stage_rd_en;
  wire [STAGE_W-1:0] stage_rd_addr;
  wire [DATA_W-1:0] stage_rd_data;

  mtm_deq_output #(
      .QUEUE_W    (QUEUE_W),
      .BEAM_W     (BEAM_W),
      .STAGE_W    (STAGE_W),
      .DATA_W     (DATA_W),
      .EVENT_SLOTS(EVENT_SLOTS)
  ) u_output (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .dp_stop      (dp_stop),
      .ch_free_count(ch_free_count),
      .ev_free      (ev_free),
      .out_has      (out_ptr_reg != wr_ptr_reg),
      .out_marker   (slot_marker[out_slot]),
      .out_poison   (slot_poison[out_slot]),
      .out_len_m1   (slot_len_m1[out_slot]),
      .out_queue    (slot_queue[out_slot]),
      .out_color    (slot_color[out_slot]),
      .out_aborted  (slot_aborted[out_slot]),
      .out_stage_end(abort_stage_end),
      .out_skip     (out_skip),
      .out_close    (out_close),
      .out_started  (out_started),
      .stage_wr     (stage_wr_reg),
      .stage_rd_en  (stage_rd_en),
      .stage_rd_addr(stage_rd_addr),
      .stage_rd_data(stage_rd_data),
      .room_release (room_release),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tdest (m_axis_tdest),
      .m_axis_tuser (m_axis_tuser),
      .ob_valid     (ob_valid),
      .ob_beam      (ob_beam),
      .ob_bytes     (ob_bytes),
      .sc_valid     (sc_valid),
      .sc_beam      (sc_beam),
      .sc_length    (sc_length),
      .sc_sent      (sc_sent),
      .ev_valid     (ev_valid),
      .ev_kind      (ev_kind),
      .ev_reason    (ev_reason),
      .ev_queue     (ev_queue),
      .ev_color     (ev_color),
      .ev_length    (ev_length)
  );

  mtm_ram_2p #(
      .DEPTH(STAGE_DEPTH),
      .WIDTH(DATA_W)
  ) u_stage_ram (
      .clk    (clk),
      .wr_en  (stage_we),
      .wr_addr(stage_wr_reg[STAGE_W-1:0]),
      .wr_data(m_axi_rdata),
      .rd_en  (stage_rd_en),
      .rd_addr(stage_rd_addr),
      .rd_data(stage_rd_data)
  );

  // Ring pointers. The output pointer steps to a registered copy of itself plus one,
  // because the close decision already ends late in the cycle.
  always @(posedge clk) begin
    if (clear) begin
      wr_ptr_reg   <= {(SLOT_W + 1) {1'b0}};
      rd_ptr_reg   <= {(SLOT_W + 1) {1'b0}};
      out_ptr_reg  <= {(SLOT_W + 1) {1'b0}};
      out_next_reg <= {{SLOT_W{1'b0}}, 1'b1};
    end else begin
      if (take) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (copy_read_done) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      if (out_close) begin
        out_ptr_reg  <= out_next_reg;
        out_next_reg <= out_next_reg + 1'b1;
      end
    end
  end

  // Fill a slot at take
  always @(posedge clk) begin
    if (take) begin
      walk_slot_reg        <= wr_slot;
      slot_record[wr_slot] <= take_record;
      slot_queue[wr_slot]  <= take_queue;
      slot_color[wr_slot]  <= take_color;
      slot_len_m1[wr_slot] <= take_len_m1;
      slot_marker[wr_slot] <= take_marker;
      slot_tail[wr_slot]   <= take_head;
    end else if (tail_set) begin
      slot_tail[walk_slot_reg] <= tail_buffer;
    end
  end

  always @(posedge clk) begin
    if (clear) begin
      slot_tail_valid <= {SLOTS{1'b0}};
      slot_poison     <= {SLOTS{1'b0}};
      slot_aborted    <= {SLOTS{1'b0}};
    end else begin
      if (take) begin
        slot_tail_valid[wr_slot] <= take_single && (take_kind != KIND_ERROR);
        slot_poison[wr_slot]     <= (take_kind == KIND_ERROR);
        slot_aborted[wr_slot]    <= 1'b0;
      end
      if (tail_set) begin
        slot_tail_valid[walk_slot_reg] <= 1'b1;
      end
      if (link_error) begin
        slot_poison[walk_slot_reg] <= 1'b1;
      end
      if (r_abort_now) begin
        slot_aborted[r_slot] <= 1'b1;
      end
    end
  end

  // Record decrements in ring order once every read beat of a copy is back
  reg                dd_valid_reg;
  reg  [  REC_W-1:0] dd_record_reg;
  reg  [QUEUE_W-1:0] dd_queue_reg;
  reg  [  LEN_W-1:0] dd_length_reg;
  reg  [  BUF_W-1:0] dd_tail_reg;
  reg                dd_tail_valid_reg;
  reg                dd_poison_reg;

  wire [ SLOT_W-1:0] dd_slot = dd_ptr_reg[SLOT_W-1:0];
  wire               dd_load = (dd_ptr_reg != rd_ptr_reg) && (!dd_valid_reg || dd_ready);

  always @(posedge clk) begin
    if (clear) begin
      dd_valid_reg <= 1'b0;
      dd_ptr_reg   <= {(SLOT_W + 1) {1'b0}};
    end else if (dd_load) begin
      dd_valid_reg <= 1'b1;
      dd_ptr_reg   <= dd_ptr_reg + 1'b1;
    end else if (dd_ready) begin
      dd_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (dd_load) begin
      dd_record_reg     <= slot_record[dd_slot];
      dd_queue_reg      <= slot_queue[dd_slot];
      dd_length_reg     <= slot_len_m1[dd_slot] + 1'b1;
      dd_tail_reg       <= slot_tail[dd_slot];
      dd_tail_valid_reg <= slot_tail_valid[dd_slot];
      dd_poison_reg     <= slot_poison[dd_slot];
    end
  end

  assign dd_valid      = dd_valid_reg;
  assign dd_record     = dd_record_reg;
  assign dd_queue      = dd_queue_reg;
  assign dd_length     = dd_length_reg;
  assign dd_tail       = dd_tail_reg;
  assign dd_tail_valid = dd_tail_valid_reg;
  assign dd_poison     = dd_poison_reg;

  // Report an uncorrectable record or link word, so that the copy's queue is
  // quarantined and the word logged
  reg read_error_reg;
  reg [`MTM_ERR_RAM_W-1:0] read_error_ram_reg;
  reg [15:0] read_error_index_reg;
  reg [QUEUE_W-1:0] read_error_queue_reg;

  always @(posedge clk) begin
    if (clear) begin
      read_error_reg <= 1'b0;
    end else begin
      read_error_reg <= (take && take_kind == KIND_ERROR) || link_error;
    end
  end

  always @(posedge clk) begin
    if (take && take_kind == KIND_ERROR) begin
      read_error_ram_reg   <= `MTM_ERR_RAM_RECORD;
      read_error_index_reg <= {{(16 - REC_W) {1'b0}}, take_record};
      read_error_queue_reg <= take_queue;
    end else if (link_error) begin
      read_error_ram_reg   <= `MTM_ERR_RAM_LINK;
      read_error_index_reg <= {{(16 - BUF_W) {1'b0}}, nb_req_buffer};
      read_error_queue_reg <= slot_queue[walk_slot_reg];
    end
  end

  assign read_error_valid = read_error_reg;
  assign read_error_ram   = read_error_ram_reg;
  assign read_error_index = read_error_index_reg;
  assign read_error_queue = read_error_queue_reg;

  // Idle once stopped with nothing in flight
  reg idle_reg;

  always @(posedge clk) begin
    if (clear) begin
      idle_reg <= 1'b0;
    end else begin
      idle_reg <= dp_stop && !m_axi_arvalid && !track_m_valid && !rr_req_valid_reg &&
          (rr_wait_reg == {PEND_COUNT_W{1'b0}}) && !nb_busy && !m_axis_tvalid && !out_started;
    end
  end

  assign idle = idle_reg;

endmodule
