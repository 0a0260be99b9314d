// Malaga-TM per-queue and per-beam statistics

`include "mtm_defs.vh"

module mtm_stats #(
    parameter integer QUEUE_W = `MTM_QUEUE_W,
    parameter integer BEAM_W = `MTM_BEAM_W,
    parameter integer ENQ_SLOTS = 16,
    parameter integer DEQ_SLOTS = 16
) (
    input wire clk,
    input wire rst_n,

    input wire                   intake_ev_valid,
    input wire [  `MTM_EV_W-1:0] intake_ev_kind,
    input wire [`MTM_DROP_W-1:0] intake_ev_reason,
    input wire [    QUEUE_W-1:0] intake_ev_queue,
    input wire [            1:0] intake_ev_color,
    input wire [ `MTM_LEN_W-1:0] intake_ev_length,

    input wire                   admit_ev_valid,
    input wire [  `MTM_EV_W-1:0] admit_ev_kind,
    input wire [`MTM_DROP_W-1:0] admit_ev_reason,
    input wire [    QUEUE_W-1:0] admit_ev_queue,
    input wire [            1:0] admit_ev_color,
    input wire [ `MTM_LEN_W-1:0] admit_ev_length,

    input  wire                   enq_ev_valid,
    input  wire [  `MTM_EV_W-1:0] enq_ev_kind,
    input  wire [`MTM_DROP_W-1:0] enq_ev_reason,
    input  wire [    QUEUE_W-1:0] enq_ev_queue,
    input  wire [            1:0] enq_ev_color,
    input  wire [ `MTM_LEN_W-1:0] enq_ev_length,
    output wire                   enq_ev_free,

    input  wire                   qman_ev_valid,
    input  wire [  `MTM_EV_W-1:0] qman_ev_kind,
    input  wire [`MTM_DROP_W-1:0] qman_ev_reason,
    input  wire [    QUEUE_W-1:0] qman_ev_queue,
    input  wire [            1:0] qman_ev_color,
    input  wire [ `MTM_LEN_W-1:0] qman_ev_length,
    output wire                   qman_ev_room,

    input  wire                   deq_ev_valid,
    input  wire [  `MTM_EV_W-1:0] deq_ev_kind,
    input  wire [`MTM_DROP_W-1:0] deq_ev_reason,
    input  wire [    QUEUE_W-1:0] deq_ev_queue,
    input  wire [            1:0] deq_ev_color,
    input  wire [ `MTM_LEN_W-1:0] deq_ev_length,
    output wire                   deq_ev_free,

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

    output wire snapshot_done,
    output wire init_done
);

  localparam integer LEN_W = `MTM_LEN_W;
  localparam integer CNT_W = `MTM_CNT_W;
  localparam integer ROW_W = 3 * CNT_W;
  localparam integer QUEUES = 1 << QUEUE_W;
  localparam integer BEAMS = 1 << BEAM_W;
  localparam integer SOURCES = 5;

  // Snapshot buffers: 16 rows for each table above the beams' flush drop rows
  localparam integer BUFFER_ROWS = 32;
  localparam integer BEAM_SMALL_W = $clog2(BEAMS + BUFFER_ROWS);

  // Event FIFOs, sized in the statistics design notes
  localparam integer INTAKE = 0;
  localparam integer ADMIT = 1;
  localparam integer ENQ = 2;
  localparam integer QMAN = 3;
  localparam integer DEQ = 4;
  localparam integer INTAKE_DEPTH = 8;
  localparam integer ADMIT_DEPTH = 8;
  localparam integer ENQ_DEPTH = ENQ_SLOTS;
  localparam integer QMAN_DEPTH = 16;
  localparam integer DEQ_DEPTH = DEQ_SLOTS;
  localparam integer COUNT_W = 5;

  // enq presents a new enqueue command only at or below this level. Up to three commands
  // inside qman and the one presented can still add their events.
  localparam integer QMAN_ROOM_LEVEL = QMAN_DEPTH - 4;

  // A snapshot starts only when the intake and admit FIFOs hold this many events or fewer,
  // which keeps them within their depth while issue stops. The other sources wait for
  // room, and a wait for them to drain could last as long as their traffic.
  localparam [COUNT_W-1:0] SNAP_START_LEVEL = 5'd1;

  // A buffer read takes an issue slot that no event wants, or any slot after this wait
  localparam integer READ_WAIT_W = 5;

  // Ops: the row of the counters and, for events with a length, the length
  localparam integer NARROW_W = 4 + QUEUE_W + 2;
  localparam integer WIDE_W = 4 + 1 + QUEUE_W + LEN_W;

  localparam [3:0] ROW_ENQ = 4'd0;
  localparam [3:0] ROW_SENT = 4'd1;
  localparam [3:0] ROW_DROP = 4'd2;
  localparam [3:0] SMALL_ROW = 4'd8;
  localparam [3:0] FINAL_ROW = 4'd7;

  localparam [2:0] JOB_IDLE = 3'd0;
  localparam [2:0] JOB_ANSWER = 3'd1;
  localparam [2:0] JOB_READ = 3'd2;
  localparam [2:0] JOB_READ_DATA = 3'd3;
  localparam [2:0] JOB_SNAP_WAIT = 3'd4;
  localparam [2:0] JOB_SNAP_DRAIN = 3'd5;
  localparam [2:0] JOB_SNAP_RUN = 3'd6;
  localparam [2:0] JOB_SNAP_TAIL = 3'd7;

  function [3:0] event_row(input [`MTM_EV_W-1:0] kind, input [`MTM_DROP_W-1:0] reason);
    begin
      case (kind)
        `MTM_EV_ENQ, `MTM_EV_ENQ_MARKED: event_row = ROW_ENQ;
        `MTM_EV_SENT: event_row = ROW_SENT;
        default: event_row = ROW_DROP + {1'b0, reason};
      endcase
    end
  endfunction

  // Lengths count for enqueues and sends, the color picks the counter of a drop
  function [LEN_W-1:0] event_value(input [`MTM_EV_W-1:0] kind, input [1:0] color,
                                   input [LEN_W-1:0] length);
    begin
      if (kind == `MTM_EV_DROP) begin
        event_value = {{(LEN_W - 2) {1'b0}}, color};
      end else begin
        event_value = length;
      end
    end
  endfunction

  // Take the events into their FIFOs
  wire [SOURCES-1:0] fifo_valid;
  wire [SOURCES-1:0] fifo_ready;
  wire [SOURCES-1:0] fifo_full_n;
  wire [NARROW_W-1:0] intake_head;
  wire [NARROW_W-1:0] admit_head;
  wire [NARROW_W-1:0] enq_head;
  wire [WIDE_W-1:0] qman_head;
  wire [WIDE_W-1:0] deq_head;
  wire [$clog2(INTAKE_DEPTH+1)-1:0] intake_count;
  wire [$clog2(ADMIT_DEPTH+1)-1:0] admit_count;
  wire [$clog2(ENQ_DEPTH+1)-1:0] enq_count;
  wire [$clog2(QMAN_DEPTH+1)-1:0] qman_count;
  wire [$clog2(DEQ_DEPTH+1)-1:0] deq_count;

  mtm_fifo #(
      .WIDTH(NARROW_W),
      .DEPTH(INTAKE_DEPTH)
  ) u_intake_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(intake_ev_valid),
      .s_ready(fifo_full_n[INTAKE]),
      .s_data ({event_row(intake_ev_kind, intake_ev_reason), intake_ev_queue, intake_ev_color}),
      .m_valid(fifo_valid[INTAKE]),
      .m_ready(fifo_ready[INTAKE]),
      .m_data (intake_head),
      .count  (intake_count)
  );

  mtm_fifo #(
      .WIDTH(NARROW_W),
      .DEPTH(ADMIT_DEPTH)
  ) u_admit_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(admit_ev_valid),
      .s_ready(fifo_full_n[ADMIT]),
      .s_data ({event_row(admit_ev_kind, admit_ev_reason), admit_ev_queue, admit_ev_color}),
      .m_valid(fifo_valid[ADMIT]),
      .m_ready(fifo_ready[ADMIT]),
      .m_data (admit_head),
      .count  (admit_count)
  );

  mtm_fifo #(
      .WIDTH(NARROW_W),
      .DEPTH(ENQ_DEPTH)
  ) u_enq_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(enq_ev_valid),
      .s_ready(fifo_full_n[ENQ]),
      .s_data ({event_row(enq_ev_kind, enq_ev_reason), enq_ev_queue, enq_ev_color}),
      .m_valid(fifo_valid[ENQ]),
      .m_ready(fifo_ready[ENQ]),
      .m_data (enq_head),
      .count  (enq_count)
  );

  mtm_fifo #(
      .WIDTH(WIDE_W),
      .DEPTH(QMAN_DEPTH)
  ) u_qman_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(qman_ev_valid),
      .s_ready(fifo_full_n[QMAN]),
      .s_data({
        event_row(qman_ev_kind, qman_ev_reason),
        qman_ev_kind == `MTM_EV_ENQ_MARKED,
        qman_ev_queue,
        event_value(qman_ev_kind, qman_ev_color, qman_ev_length)
      }),
      .m_valid(fifo_valid[QMAN]),
      .m_ready(fifo_ready[QMAN]),
      .m_data(qman_head),
      .count(qman_count)
  );

  mtm_fifo #(
      .WIDTH(WIDE_W),
      .DEPTH(DEQ_DEPTH)
  ) u_deq_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(deq_ev_valid),
      .s_ready(fifo_full_n[DEQ]),
      .s_data({
        event_row(deq_ev_kind, deq_ev_reason),
        1'b0,
        deq_ev_queue,
        event_value(deq_ev_kind, deq_ev_color, deq_ev_length)
      }),
      .m_valid(fifo_valid[DEQ]),
      .m_ready(fifo_ready[DEQ]),
      .m_data(deq_head),
      .count(deq_count)
  );

  // Return event slots to enq and deq, and tell enq whether qman's FIFO has room
  reg enq_free_reg;
  reg deq_free_reg;
  reg qman_room_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      enq_free_reg  <= 1'b0;
      deq_free_reg  <= 1'b0;
      qman_room_reg <= 1'b0;
    end else begin
      enq_free_reg  <= fifo_ready[ENQ];
      deq_free_reg  <= fifo_ready[DEQ];
      qman_room_reg <= ({1'b0, qman_count} <= QMAN_ROOM_LEVEL[$clog2(QMAN_DEPTH+1):0]);
    end
  end

  assign enq_ev_free  = enq_free_reg;
  assign deq_ev_free  = deq_free_reg;
  assign qman_ev_room = qman_room_reg;

  // Widen every head to a common op
  function [WIDE_W-1:0] widen(input [NARROW_W-1:0] head);
    begin
      widen = {head[NARROW_W-1-:4], 1'b0, head[2+:QUEUE_W], {(LEN_W - 2) {1'b0}}, head[1:0]};
    end
  endfunction

  wire [SOURCES*WIDE_W-1:0] heads = {
    deq_head, qman_head, widen(enq_head), widen(admit_head), widen(intake_head)
  };

  // Issue one event every other cycle, so that reads and writes of the pipelines
  // fall in alternate cycles
  reg phase_reg;
  reg init_done_reg;
  reg hold;
  reg steal;
  wire [SOURCES-1:0] grant;
  wire [2:0] fast_grant;
  wire issue_slot = !phase_reg && init_done_reg && !hold && !steal;
  wire issue = issue_slot && (fifo_valid != {SOURCES{1'b0}});
  wire slow_first = fifo_valid[INTAKE] || fifo_valid[ADMIT];

  // Serve intake and admit first, because the packet start rule bounds them to one
  // event in 6 cycles together, and share the rest round robin
  mtm_rr_arb #(
      .N(3)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (fifo_valid[DEQ:ENQ]),
      .grant  (fast_grant),
      .advance(issue && !slow_first)
  );

  assign grant = fifo_valid[INTAKE] ? 5'b00001 : fifo_valid[ADMIT] ? 5'b00010 : {fast_grant, 2'b00};

  assign fifo_ready = grant & {SOURCES{issue}};

  reg [WIDE_W-1:0] op;
  integer source;

  always @(*) begin
    op = {WIDE_W{1'b0}};
    for (source = 0; source < SOURCES; source = source + 1) begin
      if (grant[source]) begin
        op = op | heads[source*WIDE_W+:WIDE_W];
      end
    end
  end

  wire [        3:0] op_row = op[WIDE_W-1-:4];
  wire               op_marked = op[WIDE_W-5];
  wire [QUEUE_W-1:0] op_queue = op[LEN_W+:QUEUE_W];
  wire [  LEN_W-1:0] op_value = op[LEN_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= 1'b0;
    end else begin
      phase_reg <= !phase_reg;
    end
  end

  // Clear every word after rst_n, but not after a soft reset, which keeps the counters
  localparam integer QUEUE_BIG = 8 * QUEUES;
  localparam integer BEAM_BIG = 8 * BEAMS;
  localparam integer BEAM_SMALL = BEAMS + BUFFER_ROWS;
  localparam integer INIT_WORDS = (QUEUE_BIG > BEAM_SMALL) ? QUEUE_BIG : BEAM_SMALL;
  localparam integer INIT_W = $clog2(INIT_WORDS);
  localparam integer INIT_LAST_WORD = INIT_WORDS - 1;
  localparam [INIT_W-1:0] INIT_LAST = INIT_LAST_WORD[INIT_W-1:0];
  localparam [INIT_W:0] QUEUE_BIG_END = QUEUE_BIG[INIT_W:0];
  localparam [INIT_W:0] QUEUE_SMALL_END = QUEUES[INIT_W:0];
  localparam [INIT_W:0] BEAM_BIG_END = BEAM_BIG[INIT_W:0];
  localparam [INIT_W:0] BEAM_SMALL_END = BEAM_SMALL[INIT_W:0];

  reg [INIT_W-1:0] init_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_addr_reg <= {INIT_W{1'b0}};
      init_done_reg <= 1'b0;
    end else if (!init_done_reg) begin
      init_addr_reg <= init_addr_reg + 1'b1;
      if (init_addr_reg == INIT_LAST) begin
        init_done_reg <= 1'b1;
      end
    end
  end

  assign init_done = init_done_reg;

  // Host commands
  reg [2:0] job_state_reg;
  reg job_beam_reg;
  reg job_clear_reg;
  reg [QUEUE_W-1:0] job_entry_reg;
  reg [3:0] job_row_reg;
  reg [1:0] job_lane_reg;
  reg job_step_reg;
  reg [`MTM_RC_W-1:0] job_code_reg;
  reg rsp_valid_reg;
  reg [`MTM_RC_W-1:0] rsp_code_reg;
  reg [63:0] rsp_data_reg;
  reg snapshot_done_reg;
  reg [1:0] read_wait_reg;
  reg [READ_WAIT_W-1:0] read_age_reg;

  assign host_req_ready = (job_state_reg == JOB_IDLE);

  wire req_take = host_req_valid && host_req_ready;
  wire req_beam = (host_req_table == `MTM_TBL_STATS_BEAM);
  wire req_snap = (host_req_op == `MTM_OP_SNAPSHOT) || (host_req_op == `MTM_OP_SNAPSHOT_CLEAR);
  wire req_index_ok = req_beam ? (host_req_index[15:BEAM_W] == {(16 - BEAM_W) {1'b0}}) :
      (host_req_index[15:QUEUE_W] == {(16 - QUEUE_W) {1'b0}});

  // Place each counter of a snapshot in its buffer row and lane
  reg [3:0] field_row;
  reg [1:0] field_lane;
  reg field_ok;

  always @(*) begin
    field_ok = 1'b1;
    {field_row, field_lane} = {4'd0, 2'd0};
    case (host_req_field)
      8'd0: {field_row, field_lane} = {4'd0, 2'd0};
      8'd1: {field_row, field_lane} = {4'd0, 2'd1};
      8'd2: {field_row, field_lane} = {4'd1, 2'd0};
      8'd3: {field_row, field_lane} = {4'd1, 2'd1};
      8'd4: {field_row, field_lane} = {4'd0, 2'd2};
      8'd5: {field_row, field_lane} = {4'd2, 2'd0};
      8'd6: {field_row, field_lane} = {4'd2, 2'd1};
      8'd7: {field_row, field_lane} = {4'd2, 2'd2};
      8'd8: {field_row, field_lane} = {4'd3, 2'd0};
      8'd9: {field_row, field_lane} = {4'd3, 2'd1};
      8'd10: {field_row, field_lane} = {4'd3, 2'd2};
      8'd11: {field_row, field_lane} = {4'd4, 2'd0};
      8'd12: {field_row, field_lane} = {4'd4, 2'd1};
      8'd13: {field_row, field_lane} = {4'd4, 2'd2};
      8'd14: {field_row, field_lane} = {4'd5, 2'd0};
      8'd15: {field_row, field_lane} = {4'd5, 2'd1};
      8'd16: {field_row, field_lane} = {4'd5, 2'd2};
      8'd17: {field_row, field_lane} = {4'd6, 2'd0};
      8'd18: {field_row, field_lane} = {4'd6, 2'd1};
      8'd19: {field_row, field_lane} = {4'd6, 2'd2};
      8'd20: {field_row, field_lane} = {4'd7, 2'd0};
      8'd21: {field_row, field_lane} = {4'd7, 2'd1};
      8'd22: {field_row, field_lane} = {4'd7, 2'd2};
      8'd23: {field_row, field_lane} = {SMALL_ROW, 2'd0};
      8'd24: {field_row, field_lane} = {SMALL_ROW, 2'd1};
      8'd25: {field_row, field_lane} = {SMALL_ROW, 2'd2};
      default: field_ok = 1'b0;
    endcase
  end

  reg [2:0] take_state;
  reg [`MTM_RC_W-1:0] take_code;

  always @(*) begin
    take_state = JOB_ANSWER;
    take_code  = `MTM_RC_OK;
    if (!init_done_reg) begin
      take_code = `MTM_RC_BUSY;
    end else if (host_req_op == `MTM_OP_READ) begin
      if (field_ok) begin
        take_state = JOB_READ;
      end else begin
        take_code = `MTM_RC_BAD_FIELD;
      end
    end else if (host_req_op == `MTM_OP_WRITE) begin
      take_code = `MTM_RC_BAD_FIELD;
    end else if (!req_snap) begin
      take_code = `MTM_RC_BAD_OP;
    end else if (!req_index_ok) begin
      take_code = `MTM_RC_BAD_INDEX;
    end else begin
      take_state = JOB_SNAP_WAIT;
    end
  end

  // Check the intake and admit FIFOs against the start level
  localparam integer INTAKE_COUNT_W = $clog2(INTAKE_DEPTH + 1);
  localparam integer ADMIT_COUNT_W = $clog2(ADMIT_DEPTH + 1);

  wire intake_low = (intake_count <= SNAP_START_LEVEL[INTAKE_COUNT_W-1:0]);
  wire admit_low = (admit_count <= SNAP_START_LEVEL[ADMIT_COUNT_W-1:0]);
  wire fifos_low = intake_low && admit_low;

  wire queue_busy;
  wire beam_busy;
  wire [ROW_W-1:0] queue_data;
  wire [ROW_W-1:0] beam_data;

  // A snapshot reads a row of its entry in the first cycle of a step and clears it in
  // the second, and the word reaches the buffer in the next step's first cycle. The
  // buffers share the small RAM of the beam pipeline with row 8, so row 8 goes first
  // and no buffer write meets a beam snapshot's access to that RAM.
  wire snap_read = (job_state_reg == JOB_SNAP_RUN) && !job_step_reg;
  wire snap_clear = (job_state_reg == JOB_SNAP_RUN) && job_step_reg && job_clear_reg;
  wire snap_row_done = (job_state_reg == JOB_SNAP_RUN) && job_step_reg;
  reg [1:0] copy_pending_reg;
  reg [3:0] copy_row_reg[0:1];

  always @(posedge clk) begin
    if (!rst_n) begin
      job_state_reg     <= JOB_IDLE;
      rsp_valid_reg     <= 1'b0;
      snapshot_done_reg <= 1'b0;
      copy_pending_reg  <= 2'b00;
      read_wait_reg     <= 2'b00;
    end else begin
      rsp_valid_reg     <= 1'b0;
      snapshot_done_reg <= 1'b0;
      copy_pending_reg  <= {copy_pending_reg[0], snap_read};
      read_wait_reg     <= {read_wait_reg[0], steal};
      case (job_state_reg)
        JOB_IDLE: begin
          if (req_take) begin
            job_state_reg <= take_state;
          end
        end
        JOB_ANSWER: begin
          job_state_reg <= JOB_IDLE;
          rsp_valid_reg <= 1'b1;
        end
        JOB_READ: begin
          if (steal) begin
            job_state_reg <= JOB_READ_DATA;
          end
        end
        JOB_READ_DATA: begin
          if (read_wait_reg[1]) begin
            job_state_reg <= JOB_IDLE;
            rsp_valid_reg <= 1'b1;
          end
        end
        JOB_SNAP_WAIT: begin
          if (fifos_low) begin
            job_state_reg <= JOB_SNAP_DRAIN;
          end
        end
        JOB_SNAP_DRAIN: begin
          if (!queue_busy && !beam_busy) begin
            job_state_reg <= JOB_SNAP_RUN;
          end
        end
        JOB_SNAP_RUN: begin
          if (snap_row_done && (job_row_reg == FINAL_ROW)) begin
            job_state_reg <= JOB_SNAP_TAIL;
          end
        end
        default: begin
          if (copy_pending_reg == 2'b00) begin
            job_state_reg     <= JOB_IDLE;
            rsp_valid_reg     <= 1'b1;
            snapshot_done_reg <= 1'b1;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (req_take) begin
      job_beam_reg  <= req_beam;
      job_clear_reg <= (host_req_op == `MTM_OP_SNAPSHOT_CLEAR);
      job_entry_reg <= host_req_index[QUEUE_W-1:0];
      job_row_reg   <= req_snap ? SMALL_ROW : field_row;
      job_lane_reg  <= field_lane;
      job_step_reg  <= 1'b0;
      job_code_reg  <= take_code;
    end else if (job_state_reg == JOB_SNAP_RUN) begin
      job_step_reg <= !job_step_reg;
      if (snap_row_done) begin
        job_row_reg <= (job_row_reg == SMALL_ROW) ? 4'd0 : job_row_reg + 1'b1;
      end
    end
    copy_row_reg[0] <= job_row_reg;
    copy_row_reg[1] <= copy_row_reg[0];
  end

  // Respond with the lane of the buffer word
  always @(posedge clk) begin
    if (job_state_reg == JOB_ANSWER) begin
      rsp_code_reg <= job_code_reg;
      rsp_data_reg <= 64'd0;
    end else if (job_state_reg == JOB_READ_DATA) begin
      rsp_code_reg <= `MTM_RC_OK;
      rsp_data_reg <= beam_data[job_lane_reg*CNT_W+:CNT_W];
    end else if (job_state_reg == JOB_SNAP_TAIL) begin
      rsp_code_reg <= `MTM_RC_OK;
      rsp_data_reg <= 64'd0;
    end
  end

  assign host_rsp_valid = rsp_valid_reg;
  assign host_rsp_code  = rsp_code_reg;
  assign host_rsp_data  = rsp_data_reg;
  assign snapshot_done  = snapshot_done_reg;

  // Hold events from the start of a snapshot's drain to its end, and take one issue
  // slot for a buffer read
  always @(*) begin
    hold  = (job_state_reg == JOB_SNAP_DRAIN) || (job_state_reg == JOB_SNAP_RUN) ||
        (job_state_reg == JOB_SNAP_TAIL);
    steal = (job_state_reg == JOB_READ) && !phase_reg && (read_wait_reg == 2'b00) &&
        ((fifo_valid == {SOURCES{1'b0}}) || (&read_age_reg));
  end

  always @(posedge clk) begin
    if (job_state_reg != JOB_READ) begin
      read_age_reg <= {READ_WAIT_W{1'b0}};
    end else if (!(&read_age_reg)) begin
      read_age_reg <= read_age_reg + 1'b1;
    end
  end

  // Direct accesses to the queue pipeline: clearing and snapshots of a queue
  wire snap_access = snap_read || snap_clear;
  wire snap_small = (job_row_reg == SMALL_ROW);
  reg queue_acc_big;
  reg queue_acc_small;
  reg queue_acc_write;
  reg [QUEUE_W+2:0] queue_acc_big_addr;
  reg [QUEUE_W-1:0] queue_acc_small_addr;

  always @(*) begin
    queue_acc_big = snap_access && !job_beam_reg && !snap_small;
    queue_acc_small = snap_access && !job_beam_reg && snap_small;
    queue_acc_write = snap_clear;
    queue_acc_big_addr = {job_row_reg[2:0], job_entry_reg};
    queue_acc_small_addr = job_entry_reg;
    if (!init_done_reg) begin
      queue_acc_big = ({1'b0, init_addr_reg} < QUEUE_BIG_END);
      queue_acc_small = ({1'b0, init_addr_reg} < QUEUE_SMALL_END);
      queue_acc_write = 1'b1;
      queue_acc_big_addr = init_addr_reg[QUEUE_W+2:0];
      queue_acc_small_addr = init_addr_reg[QUEUE_W-1:0];
    end
  end

  // Direct accesses to the beam pipeline: clearing, snapshots of a beam, and the
  // buffers of both tables
  localparam [BEAM_SMALL_W-1:0] BUFFER_BASE = BEAMS[BEAM_SMALL_W-1:0];
  wire beam_copy = copy_pending_reg[1];
  wire [3:0] copy_row = copy_row_reg[1];
  reg beam_acc_big;
  reg beam_acc_big_write;
  reg [BEAM_W+2:0] beam_acc_big_addr;
  reg beam_acc_small;
  reg beam_acc_small_write;
  reg [BEAM_SMALL_W-1:0] beam_acc_small_addr;
  reg [ROW_W-1:0] beam_acc_small_wdata;

  always @(*) begin
    beam_acc_big = snap_access && job_beam_reg && !snap_small;
    beam_acc_big_write = snap_clear;
    beam_acc_big_addr = {job_row_reg[2:0], job_entry_reg[BEAM_W-1:0]};
    beam_acc_small = 1'b0;
    beam_acc_small_write = 1'b0;
    beam_acc_small_addr = {{(BEAM_SMALL_W - BEAM_W) {1'b0}}, job_entry_reg[BEAM_W-1:0]};
    beam_acc_small_wdata = {ROW_W{1'b0}};
    if (!init_done_reg) begin
      beam_acc_big = ({1'b0, init_addr_reg} < BEAM_BIG_END);
      beam_acc_big_write = 1'b1;
      beam_acc_big_addr = init_addr_reg[BEAM_W+2:0];
      beam_acc_small = ({1'b0, init_addr_reg} < BEAM_SMALL_END);
      beam_acc_small_write = 1'b1;
      beam_acc_small_addr = init_addr_reg[BEAM_SMALL_W-1:0];
    end else if (beam_copy) begin
      beam_acc_small = 1'b1;
      beam_acc_small_write = 1'b1;
      beam_acc_small_addr = BUFFER_BASE + {job_beam_reg, copy_row};
      beam_acc_small_wdata = job_beam_reg ? beam_data : queue_data;
    end else if (steal) begin
      beam_acc_small = 1'b1;
      beam_acc_small_addr = BUFFER_BASE + {job_beam_reg, job_row_reg};
    end else if (snap_access && job_beam_reg && snap_small) begin
      beam_acc_small = 1'b1;
      beam_acc_small_write = snap_clear;
    end
  end

  mtm_stats_pipe #(
      .ENTRY_W(QUEUE_W),
      .EXTRA  (0)
  ) u_queue_pipe (
      .clk            (clk),
      .rst_n          (rst_n),
      .op_valid       (issue),
      .op_row         (op_row),
      .op_entry       (op_queue),
      .op_value       (op_value),
      .op_marked      (op_marked),
      .acc_big        (queue_acc_big),
      .acc_big_write  (queue_acc_write),
      .acc_big_addr   (queue_acc_big_addr),
      .acc_small      (queue_acc_small),
      .acc_small_write(queue_acc_write),
      .acc_small_addr (queue_acc_small_addr),
      .acc_small_wdata({ROW_W{1'b0}}),
      .data           (queue_data),
      .busy           (queue_busy)
  );

  mtm_stats_pipe #(
      .ENTRY_W(BEAM_W),
      .EXTRA  (BUFFER_ROWS)
  ) u_beam_pipe (
      .clk            (clk),
      .rst_n          (rst_n),
      .op_valid       (issue),
      .op_row         (op_row),
      .op_entry       (op_queue[QUEUE_W-1-:BEAM_W]),
      .op_value       (op_value),
      .op_marked      (op_marked),
      .acc_big        (beam_acc_big),
      .acc_big_write  (beam_acc_big_write),
      .acc_big_addr   (beam_acc_big_addr),
      .acc_small      (beam_acc_small),
      .acc_small_write(beam_acc_small_write),
      .acc_small_addr (beam_acc_small_addr),
      .acc_small_wdata(beam_acc_small_wdata),
      .data           (beam_data),
      .busy           (beam_busy)
  );

endmodule
