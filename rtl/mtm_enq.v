// Enqueue unit

`include "mtm_defs.vh"

module mtm_enq #(
    parameter QUEUE_W = `MTM_QUEUE_W,
    parameter BEAM_W = `MTM_BEAM_W,
    parameter BUF_W = `MTM_BUF_W,
    parameter REC_W = `MTM_REC_W,
    parameter EVENT_SLOTS = 16
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   dp_rst,
    input  wire                   dp_stop,
    output wire                   init_done,
    output wire                   idle,
    output wire                   fatal,
    input  wire [            8:0] cfg_buffer_base,
    input  wire [`MTM_TIME_W-1:0] time_now,
    input  wire [`MTM_TIME_W-1:0] cfg_age_limit,

    input  wire                      pk_valid,
    output wire                      pk_ready,
    input  wire [   `MTM_DATA_W-1:0] pk_data,
    input  wire [   `MTM_KEEP_W-1:0] pk_keep,
    input  wire                      pk_last,
    input  wire                      pk_len_error,
    input  wire                      pk_first,
    input  wire [QUEUE_W-BEAM_W-1:0] pk_class,
    input  wire [   (1<<BEAM_W)-1:0] pk_copy_mask,
    input  wire [ `MTM_REFCNT_W-1:0] pk_copies,
    input  wire [       QUEUE_W-1:0] pk_owner,
    input  wire [    `MTM_LEN_W-1:0] pk_length,
    input  wire [  `MTM_COLOR_W-1:0] pk_color,
    input  wire                      pk_marked,

    input  wire             ab_valid,
    output wire             ab_ready,
    input  wire [BUF_W-1:0] ab_buffer,

    output wire             lw_valid,
    input  wire             lw_ready,
    output wire [BUF_W-1:0] lw_buffer,
    output wire [BUF_W-1:0] lw_next,

    output wire                        cr_valid,
    input  wire                        cr_ready,
    output wire [           BUF_W-1:0] cr_head,
    output wire [`MTM_BUF_COUNT_W-1:0] cr_count,
    output wire [           BUF_W-1:0] cr_tail,
    output wire                        cr_tail_valid,

    output wire                       m_axi_awvalid,
    input  wire                       m_axi_awready,
    output wire [  `MTM_AXI_ID_W-1:0] m_axi_awid,
    output wire [`MTM_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [                7:0] m_axi_awlen,
    output wire [                2:0] m_axi_awsize,
    output wire [                1:0] m_axi_awburst,
    output wire                       m_axi_wvalid,
    input  wire                       m_axi_wready,
    output wire [    `MTM_DATA_W-1:0] m_axi_wdata,
    output wire [    `MTM_KEEP_W-1:0] m_axi_wstrb,
    output wire                       m_axi_wlast,
    input  wire                       m_axi_bvalid,
    output wire                       m_axi_bready,
    input  wire [  `MTM_AXI_ID_W-1:0] m_axi_bid,
    input  wire [                1:0] m_axi_bresp,

    input  wire                  qman_ev_room,
    output wire                  eq_valid,
    input  wire                  eq_ready,
    output wire [   QUEUE_W-1:0] eq_queue,
    output wire [     REC_W-1:0] eq_record,
    output wire [`MTM_LEN_W-1:0] eq_length,
    output wire                  eq_marked,

    input  wire                    rr_req_valid,
    output wire                    rr_req_ready,
    input  wire [       REC_W-1:0] rr_req_record,
    output wire                    rr_rsp_valid,
    output wire [       BUF_W-1:0] rr_rsp_head,
    output wire [  `MTM_LEN_W-1:0] rr_rsp_length,
    output wire [ `MTM_TIME_W-1:0] rr_rsp_time,
    output wire                    rr_rsp_aged,
    output wire [`MTM_COLOR_W-1:0] rr_rsp_color,
    output wire                    rr_rsp_error,

    input  wire                   dd_valid,
    output wire                   dd_ready,
    input  wire [      REC_W-1:0] dd_record,
    input  wire [    QUEUE_W-1:0] dd_queue,
    input  wire [ `MTM_LEN_W-1:0] dd_length,
    input  wire [      BUF_W-1:0] dd_tail,
    input  wire                   dd_tail_valid,
    input  wire                   dd_poison,
    input  wire                   qd_valid,
    output wire                   qd_ready,
    input  wire [      REC_W-1:0] qd_record,
    input  wire [    QUEUE_W-1:0] qd_queue,
    input  wire [`MTM_DROP_W-1:0] qd_reason,
    input  wire [ `MTM_LEN_W-1:0] qd_length,

    output wire                  rl_valid,
    input  wire                  rl_ready,
    output wire [   QUEUE_W-1:0] rl_queue,
    output wire [`MTM_LEN_W-1:0] rl_length,
    output wire                  rl_copy,
    output wire                  rl_entry,
    output wire                  rl_free,
    output wire [   QUEUE_W-1:0] rl_owner,

    output wire                   ev_valid,
    output wire [  `MTM_EV_W-1:0] ev_kind,
    output wire [`MTM_DROP_W-1:0] ev_reason,
    output wire [    QUEUE_W-1:0] ev_queue,
    output wire [            1:0] ev_color,
    output wire [ `MTM_LEN_W-1:0] ev_length,
    input  wire                   ev_free,

    input  wire             sc_req_valid,
    output wire             sc_req_ready,
    input  wire [REC_W-1:0] sc_req_index,
    output wire             sc_rsp_valid,
    output wire             sc_rsp_single,
    output wire             sc_rsp_double,

    input  wire inject_arm,
    input  wire inject_double,
    output wire inject_done,

    output wire               dec_error_valid,
    output wire [  REC_W-1:0] dec_error_record,
    output wire [QUEUE_W-1:0] dec_error_queue,
    output wire [    BUF_W:0] held_count
);

  localparam CLASS_W = QUEUE_W - BEAM_W;
  localparam NUM_BEAMS = 1 << BEAM_W;

  // Every piece of datapath state restarts on a datapath reset
  wire                        engine_rst_n = rst_n && !dp_rst;

  wire                        done_valid;
  wire                        done_ready;
  wire                        done_ok;
  wire [           BUF_W-1:0] done_head;
  wire [           BUF_W-1:0] done_tail;
  wire [`MTM_BUF_COUNT_W-1:0] done_count;
  wire [      `MTM_LEN_W-1:0] done_length;
  wire [   `MTM_REFCNT_W-1:0] done_copies;
  wire [       NUM_BEAMS-1:0] done_mask;
  wire [         CLASS_W-1:0] done_class;
  wire [         QUEUE_W-1:0] done_owner;
  wire [    `MTM_COLOR_W-1:0] done_color;
  wire                        done_marked;
  wire                        writer_busy;
  wire                        stream_busy;
  wire                        records_busy;
  wire                        enqueue_busy;
  wire                        release_busy;
  wire                        record_wait;
  wire                        record_give_up;

  // Time an enqueue command that qman leaves waiting while the datapath stops
  localparam STALL_W = 9;

  reg  [STALL_W-1:0] enqueue_stall_reg;
  wire               enqueue_stalled = enqueue_stall_reg[STALL_W-1];

  always @(posedge clk) begin
    if (!engine_rst_n) begin
      enqueue_stall_reg <= {STALL_W{1'b0}};
    end else if (dp_stop && enqueue_busy && !(eq_valid && eq_ready)) begin
      if (!enqueue_stalled) begin
        enqueue_stall_reg <= enqueue_stall_reg + 1'b1;
      end
    end else begin
      enqueue_stall_reg <= {STALL_W{1'b0}};
    end
  end

  mtm_enq_writer #(
      .QUEUE_W(QUEUE_W),
      .BEAM_W (BEAM_W),
      .BUF_W  (BUF_W)
  ) u_writer (
      .clk            (clk),
      .rst_n          (engine_rst_n),
      .enable         (init_done),
      .dp_stop        (dp_stop),
      .flush          (enqueue_stalled),
      .done_abandon   (record_give_up),
      .cfg_buffer_base(cfg_buffer_base),
      .pk_valid       (pk_valid),
      .pk_ready       (pk_ready),
      .pk_data        (pk_data),
      .pk_keep        (pk_keep),
      .pk_last        (pk_last),
      .pk_len_error   (pk_len_error),
      .pk_first       (pk_first),
      .pk_class       (pk_class),
      .pk_copy_mask   (pk_copy_mask),
      .pk_copies      (pk_copies),
      .pk_owner       (pk_owner),
      .pk_length      (pk_length),
      .pk_color       (pk_color),
      .pk_marked      (pk_marked),
      .ab_valid       (ab_valid),
      .ab_ready       (ab_ready),
      .ab_buffer      (ab_buffer),
      .lw_valid       (lw_valid),
      .lw_ready       (lw_ready),
      .lw_buffer      (lw_buffer),
      .lw_next        (lw_next),
      .m_axi_awvalid  (m_axi_awvalid),
      .m_axi_awready  (m_axi_awready),
      .m_axi_awid     (m_axi_awid),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_awsize   (m_axi_awsize),
      .m_axi_awburst  (m_axi_awburst),
      .m_axi_wvalid   (m_axi_wvalid),
      .m_axi_wready   (m_axi_wready),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wstrb    (m_axi_wstrb),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (m_axi_bready),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp),
      .done_valid     (done_valid),
      .done_ready     (done_ready),
      .done_ok        (done_ok),
      .done_head      (done_head),
      .done_tail      (done_tail),
      .done_count     (done_count),
      .done_length    (done_length),
      .done_copies    (done_copies),
      .done_mask      (done_mask),
      .done_class     (done_class),
      .done_owner     (done_owner),
      .done_color     (done_color),
      .done_marked    (done_marked),
      .busy           (writer_busy),
      .stream_busy    (stream_busy)
  );

  // Count free event slots of the statistics unit. It keeps its FIFOs through dp_rst, so
  // only rst_n starts the count again. A slot leaves the count when its event is sent,
  // and is promised from the start of the abandon or decrement until then. dp_rst can
  // clear a decrement that qman handed over after the controller saw idle, and then
  // drops the promise instead of losing the slot.
  localparam EVENT_COUNT_W = $clog2(EVENT_SLOTS + 1);
  localparam [EVENT_COUNT_W-1:0] EVENT_SLOT_COUNT = EVENT_SLOTS;

  reg [EVENT_COUNT_W-1:0] ev_slots_reg;
  reg [1:0] ev_promised_reg;
  wire ev_slot_take;
  wire ev_slot_ok = (ev_slots_reg > {{(EVENT_COUNT_W - 2) {1'b0}}, ev_promised_reg});

  always @(posedge clk) begin
    if (!rst_n) begin
      ev_slots_reg <= EVENT_SLOT_COUNT;
    end else begin
      ev_slots_reg <= ev_slots_reg - {{(EVENT_COUNT_W - 1) {1'b0}}, ev_valid} +
          {{(EVENT_COUNT_W - 1) {1'b0}}, ev_free};
    end
  end

  always @(posedge clk) begin
    if (!engine_rst_n) begin
      ev_promised_reg <= 2'd0;
    end else begin
      ev_promised_reg <= ev_promised_reg + {1'b0, ev_slot_take} - {1'b0, ev_valid};
    end
  end

  // Abandon a good packet that waits for a record while the datapath stops. After FATAL
  // the record list may never offer one, and the soft reset would then wait for ever.
  localparam STARVE_W = 5;
  localparam [STARVE_W-1:0] STARVE_LIMIT = 16;

  reg [STARVE_W-1:0] record_starve_reg;
  wire record_starved = (record_starve_reg == STARVE_LIMIT);

  always @(posedge clk) begin
    if (!engine_rst_n) begin
      record_starve_reg <= {STARVE_W{1'b0}};
    end else if (dp_stop && record_wait) begin
      if (!record_starved) begin
        record_starve_reg <= record_starve_reg + 1'b1;
      end
    end else begin
      record_starve_reg <= {STARVE_W{1'b0}};
    end
  end

  assign record_give_up = record_starved && record_wait;

  mtm_enq_records #(
      .QUEUE_W(QUEUE_W),
      .BEAM_W (BEAM_W),
      .BUF_W  (BUF_W),
      .REC_W  (REC_W)
  ) u_records (
      .clk          (clk),
      .rst_n        (engine_rst_n),
      .time_now     (time_now),
      .cfg_age_limit(cfg_age_limit),
      .init_done    (init_done),
      .fatal        (fatal),
      .busy         (records_busy),
      .enqueue_busy (enqueue_busy),
      .release_busy (release_busy),
      .record_wait  (record_wait),
      .done_valid   (done_valid),
      .done_ready   (done_ready),
      .done_ok      (done_ok),
      .done_head    (done_head),
      .done_tail    (done_tail),
      .done_count   (done_count),
      .done_length  (done_length),
      .done_copies  (done_copies),
      .done_mask    (done_mask),
      .done_class   (done_class),
      .done_owner   (done_owner),
      .done_color   (done_color),
      .done_marked  (done_marked),
      .eq_room      (qman_ev_room),
      .eq_valid     (eq_valid),
      .eq_ready     (eq_ready),
      .eq_queue     (eq_queue),
      .eq_record    (eq_record),
      .eq_length    (eq_length),
      .eq_marked    (eq_marked),
      .rr_req_valid (rr_req_valid),
      .rr_req_ready (rr_req_ready),
      .rr_req_record(rr_req_record),
      .rr_rsp_valid (rr_rsp_valid),
      .rr_rsp_head  (rr_rsp_head),
      .rr_rsp_length(rr_rsp_length),
      .rr_rsp_time  (rr_rsp_time),
      .rr_rsp_aged  (rr_rsp_aged),
      .rr_rsp_color (rr_rsp_color),
      .rr_rsp_error (rr_rsp_error),
      .dd_valid     (dd_valid),
      .dd_ready     (dd_ready),
      .dd_record    (dd_record),
      .dd_queue     (dd_queue),
      .dd_length    (dd_length),
      .dd_tail      (dd_tail),
      .dd_tail_valid(dd_tail_valid),
      .dd_poison    (dd_poison),
      .qd_valid     (qd_valid),
      .qd_ready     (qd_ready),
      .qd_record    (qd_record),
      .qd_queue     (qd_queue),
      .qd_reason    (qd_reason),
      .qd_length    (qd_length),
      .cr_valid     (cr_valid),
      .cr_ready     (cr_ready),
      .cr_head      (cr_head),
      .cr_count     (cr_count),
      .cr_tail      (cr_tail),
      .cr_tail_valid(cr_tail_valid),
      .rl_valid     (rl_valid),
      .rl_ready     (rl_ready),
      .rl_queue     (rl_queue),
      .rl_length    (rl_length),
      .rl_copy      (rl_copy),
      .rl_entry     (rl_entry),
      .rl_free      (rl_free),
      .rl_owner     (rl_owner),
      .ev_slot_ok   (ev_slot_ok),
      .ev_slot_take (ev_slot_take),
      .ev_valid     (ev_valid),
      .ev_kind      (ev_kind),
      .ev_reason    (ev_reason),
      .ev_queue     (ev_queue),
      .ev_color     (ev_color),
      .ev_length    (ev_length),

      .sc_req_valid (sc_req_valid),
      .sc_req_ready (sc_req_ready),
      .sc_req_index (sc_req_index),
      .sc_rsp_valid (sc_rsp_valid),
      .sc_rsp_single(sc_rsp_single),
      .sc_rsp_double(sc_rsp_double),
      .inject_arm   (inject_arm),
      .inject_double(inject_double),
      .inject_done  (inject_done),
      .dec_error_valid (dec_error_valid),
      .dec_error_record(dec_error_record),
      .dec_error_queue (dec_error_queue)
  );

  // Count the buffers held by packets, from their allocation until their chain is
  // returned, for the leak audit. It is kept apart from the allocator's free count.
  reg [BUF_W:0] held_reg;
  reg taken_reg;
  wire [BUF_W:0] taken = {{BUF_W{1'b0}}, taken_reg};
  wire [BUF_W:0] returned = (cr_valid && cr_ready) ? chain_buffers(cr_count) : {(BUF_W + 1) {1'b0}};

  // Fit a chain's buffer count to the held count, which is narrower at small sizes
  function [BUF_W:0] chain_buffers;
    input [`MTM_BUF_COUNT_W-1:0] count;
    integer bit_index;
    begin
      chain_buffers = {(BUF_W + 1) {1'b0}};
      for (
          bit_index = 0;
          bit_index <= BUF_W && bit_index < `MTM_BUF_COUNT_W;
          bit_index = bit_index + 1
      ) begin
        chain_buffers[bit_index] = count[bit_index];
      end
    end
  endfunction

  // Count a buffer taken a cycle late, which keeps the writer's buffer handshake off the
  // adder. The audit reads the count only after a long quiet window.
  always @(posedge clk) begin
    if (!engine_rst_n) begin
      taken_reg <= 1'b0;
      held_reg  <= {(BUF_W + 1) {1'b0}};
    end else begin
      taken_reg <= ab_valid && ab_ready;
      held_reg  <= held_reg + taken - returned;
    end
  end

  assign held_count = held_reg;

  // Stay busy while qman may still answer an enqueue command with a decrement, so that a
  // soft reset never clears a refused or flushed copy before its drop is counted. qman
  // answers a command within 5 cycles of taking it.
  localparam [2:0] SETTLE_CYCLES = 3'd7;

  reg [2:0] settle_reg;

  always @(posedge clk) begin
    if (!engine_rst_n) begin
      settle_reg <= 3'd0;
    end else if (eq_valid && eq_ready) begin
      settle_reg <= SETTLE_CYCLES;
    end else if (settle_reg != 3'd0) begin
      settle_reg <= settle_reg - 1'b1;
    end
  end

  // Let the soft reset through once an enqueue command has waited 256 cycles for qman while
  // the datapath stops, because after FATAL qman may never free an entry for it. The writer
  // drops the packets behind it as their responses return, and dp_rst clears the rest like
  // queued copies. Writes and link writes must still have finished.
  wire settled = !qd_valid && (settle_reg == 3'd0);
  wire stalled_idle = enqueue_stalled && !stream_busy && !release_busy;

  assign idle = settled && ((!writer_busy && !records_busy) || stalled_idle);

endmodule
