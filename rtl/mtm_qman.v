// Malaga-TM queue manager

`include "mtm_defs.vh"

module mtm_qman #(
    parameter QUEUE_W = `MTM_QUEUE_W,
    parameter BEAM_W  = `MTM_BEAM_W,
    parameter REC_W   = `MTM_REC_W,
    parameter ENT_W   = `MTM_ENT_W
) (
    input  wire clk,
    input  wire rst_n,
    input  wire dp_rst,
    input  wire dp_stop,
    output wire init_done,
    output wire fatal,

    input  wire                  eq_valid,
    output wire                  eq_ready,
    input  wire [   QUEUE_W-1:0] eq_queue,
    input  wire [     REC_W-1:0] eq_record,
    input  wire [`MTM_LEN_W-1:0] eq_length,
    input  wire                  eq_marked,

    input  wire               pop_valid,
    output wire               pop_ready,
    input  wire [QUEUE_W-1:0] pop_queue,

    output wire                  pc_valid,
    input  wire                  pc_ready,
    output wire [   QUEUE_W-1:0] pc_queue,
    output wire [     REC_W-1:0] pc_record,
    output wire [`MTM_LEN_W-1:0] pc_length,

    output wire                  qe_valid,
    input  wire                  qe_ready,
    output wire [   QUEUE_W-1:0] qe_queue,
    output wire [`MTM_QEV_W-1:0] qe_kind,
    output wire [`MTM_LEN_W-1:0] qe_length,
    output wire                  qe_length_valid,

    output wire               fq_block_valid,
    input  wire               fq_block_ready,
    output wire [QUEUE_W-1:0] fq_block_queue,
    input  wire               fq_ack_valid,
    input  wire [QUEUE_W-1:0] fq_ack_queue,
    output wire               fq_resume_valid,
    input  wire               fq_resume_ready,
    output wire [QUEUE_W-1:0] fq_resume_queue,

    output wire               qd_valid,
    input  wire               qd_ready,
    output wire [  REC_W-1:0] qd_record,
    output wire [QUEUE_W-1:0] qd_queue,
    output wire [`MTM_DROP_W-1:0] qd_reason,
    output wire [`MTM_LEN_W-1:0] qd_length,

    output wire               qf_valid,
    output wire [QUEUE_W-1:0] qf_queue,
    output wire               qf_flush,
    output wire               qf_quarantine,
    output wire               qf_raised,
    input  wire               qf_room,
    output wire               entry_free,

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

    output wire                   ev_valid,
    output wire [  `MTM_EV_W-1:0] ev_kind,
    output wire [`MTM_DROP_W-1:0] ev_reason,
    output wire [    QUEUE_W-1:0] ev_queue,
    output wire [            1:0] ev_color,
    output wire [ `MTM_LEN_W-1:0] ev_length,

    input  wire               qr_valid,
    output wire               qr_ready,
    input  wire [QUEUE_W-1:0] qr_queue,
    output wire               entry_error_valid,
    output wire [  ENT_W-1:0] entry_error_index,

    input  wire             sc_req_valid,
    output wire             sc_req_ready,
    input  wire [ENT_W-1:0] sc_req_index,
    output wire             sc_rsp_valid,
    output wire             sc_rsp_single,
    output wire             sc_rsp_double,

    input  wire inject_arm,
    input  wire inject_double,
    output wire inject_done
);

  localparam LEN_W = `MTM_LEN_W;
  localparam FIFO_DEPTH = 4;
  localparam FILL_W = $clog2(FIFO_DEPTH + 1);
  localparam [FILL_W:0] FILL_LIMIT = FIFO_DEPTH - 3;
  localparam EVENT_DEPTH = 6;
  localparam [FILL_W:0] EVENT_LIMIT = EVENT_DEPTH - 3;
  localparam EVENT_W = QUEUE_W + `MTM_QEV_W + LEN_W + 1;

  // Pipeline commands issued from here
  localparam [2:0] CMD_ENQ = 3'd0;
  localparam [2:0] CMD_POP = 3'd1;
  localparam [2:0] CMD_REMOVE = 3'd2;
  localparam [2:0] CMD_READ = 3'd3;
  localparam [2:0] CMD_QUARANTINE = 3'd6;

  // Issue requesters
  localparam REQ_ENQ = 0;
  localparam REQ_POP = 1;
  localparam REQ_HOST = 2;
  localparam REQ_REMOVE = 3;

  // Hold the datapath in reset one cycle past dp_rst. The simulator judges a checker attempt
  // by the reset value at its last clock, so the shared blocks' hold checks would otherwise
  // fail on a transfer that the reset cut short.
  reg  dp_rst_hold_reg;
  wire datapath_rst_n = rst_n & ~dp_rst & ~dp_rst_hold_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      dp_rst_hold_reg <= 1'b0;
    end else begin
      dp_rst_hold_reg <= dp_rst;
    end
  end

  // Engine, entry and flush connections
  wire                       state_init_done;
  wire                       list_init_done;
  wire                       ready = state_init_done && list_init_done;
  wire                       free_valid;
  wire [          ENT_W-1:0] free_index;
  wire [            ENT_W:0] free_count;
  wire                       entry_access;
  wire                       entry_en;
  wire                       entry_we;
  wire [          ENT_W-1:0] entry_addr;
  wire [`MTM_ENT_DATA_W-1:0] entry_wfields;
  wire [                6:0] entry_wcheck;
  wire [          ENT_W-1:0] read_next;
  wire [          LEN_W-1:0] read_length;
  wire [          REC_W-1:0] read_record;
  wire                       read_double;
  wire                       pc_push;
  wire [        QUEUE_W-1:0] out_queue;
  wire [          REC_W-1:0] out_record;
  wire [          LEN_W-1:0] out_length;
  wire                       qe_push;
  wire [        QUEUE_W-1:0] qe_push_queue;
  wire [     `MTM_QEV_W-1:0] qe_push_kind;
  wire [          LEN_W-1:0] qe_push_length;
  wire                       qe_push_length_valid;
  wire                       qd_push;
  wire [    `MTM_DROP_W-1:0] qd_push_reason;
  wire                       count_valid;
  wire                       count_marked;
  wire                       return_push;
  wire [          ENT_W-1:0] return_entry;
  wire                       flush_set;
  wire                       remove_done;
  wire                       resume_answered;
  wire                       resume_wait;
  wire [        QUEUE_W-1:0] stage_queue;
  wire                       pipeline_idle;
  wire                       stage_rsp_valid;
  wire [      `MTM_RC_W-1:0] stage_rsp_code;
  wire [               63:0] stage_rsp_data;
  wire                       host_request;
  wire [                2:0] host_cmd;
  wire [        QUEUE_W-1:0] host_queue;
  wire [   `MTM_FIELD_W-1:0] host_field;
  wire                       removing;
  wire [        QUEUE_W-1:0] remove_queue;
  wire                       hold;

  // Output FIFO fills
  wire [         FILL_W-1:0] pc_fill;
  wire [         FILL_W-1:0] qe_fill;
  wire [         FILL_W-1:0] qd_fill;
  wire [         FILL_W-1:0] return_fill;
  wire                       return_take;

  // Work out the room in each FIFO for the next cycle, so that the issue check reads it
  // from a register
  wire [           FILL_W:0] pc_fill_next = {1'b0, pc_fill} + pc_push - (pc_valid && pc_ready);
  wire [           FILL_W:0] qe_fill_next = {1'b0, qe_fill} + qe_push - (qe_valid && qe_ready);
  wire [           FILL_W:0] qd_fill_next = {1'b0, qd_fill} + qd_push - (qd_valid && qd_ready);
  wire [           FILL_W:0] return_fill_next = {1'b0, return_fill} + return_push - return_take;
  wire                       pc_room_next = pc_fill_next <= FILL_LIMIT;
  wire                       qe_room_next = qe_fill_next <= EVENT_LIMIT;
  wire                       qd_room_next = qd_fill_next <= FILL_LIMIT;
  wire                       return_room_next = return_fill_next <= FILL_LIMIT;

  reg                        phase_reg;
  reg                        enq_room_reg;
  reg                        pop_room_reg;
  reg                        remove_room_reg;

  always @(posedge clk) begin
    if (!datapath_rst_n) begin
      phase_reg       <= 1'b0;
      enq_room_reg    <= 1'b0;
      pop_room_reg    <= 1'b0;
      remove_room_reg <= 1'b0;
    end else begin
      phase_reg       <= ready ? ~phase_reg : 1'b0;
      enq_room_reg    <= qe_room_next && qd_room_next && return_room_next;
      pop_room_reg    <= pc_room_next && qe_room_next && return_room_next;
      remove_room_reg <= qd_room_next && return_room_next;
    end
  end

  // Hold back every command that can change a queue flag while admit has no room for the
  // change. A pop or removal can meet an uncorrectable entry word, which is known only
  // after the read.
  wire host_flag = host_request && host_cmd != CMD_READ;

  // Pause a flush's removal while the datapath stops for a soft reset, so that enq can
  // report idle. The reset clears the rest of the queue.
  wire remove_request = removing && !dp_stop;

  // Arbitrate the issue slot. A pop goes first, so that its answer reaches the scheduler
  // before the beam's next decision needs the length it brings. The other requesters
  // take turns round robin, each winning against the requests ahead of it in turn, so a
  // ready depends on the other valids through one gate level.
  wire       issue_slot = ready && !phase_reg && !hold;
  wire [3:0] request;
  assign request[REQ_ENQ] = eq_valid && free_valid && enq_room_reg;
  assign request[REQ_POP] = pop_valid && pop_room_reg && qf_room;
  assign request[REQ_HOST] = host_request && (qf_room || !host_flag);
  assign request[REQ_REMOVE] = remove_request && remove_room_reg && qf_room;

  reg  [3:0] turn_reg;
  wire [3:0] win;
  genvar requester;
  generate
    for (requester = 0; requester < 4; requester = requester + 1) begin : g_win
      localparam [3:0] BELOW = (4'd1 << requester) - 4'd1;
      wire [3:0] ahead = turn_reg[requester] ? (turn_reg & BELOW) : (turn_reg | BELOW);
      localparam [3:0] POP_BIT = 4'd1 << REQ_POP;
      wire [3:0] beaten_by = requester == REQ_POP ? 4'd0 : (request & ahead) | (request & POP_BIT);
      assign win[requester] = request[requester] && !(|beaten_by);
    end
  endgenerate

  wire issue = issue_slot && (|win);
  wire issue_enq = issue_slot && win[REQ_ENQ];
  wire issue_pop = issue_slot && win[REQ_POP];
  wire issue_host = issue_slot && win[REQ_HOST];
  wire issue_remove = issue_slot && win[REQ_REMOVE];

  // Quarantine a queue in a slot that no other requester wants
  wire issue_quarantine = issue_slot && !(|request) && qr_valid && qf_room;
  assign qr_ready = issue_quarantine;

  // Start the next turn above the winner, except after a pop
  always @(posedge clk) begin
    if (!datapath_rst_n) begin
      turn_reg <= 4'b1111;
    end else if (issue && !win[REQ_POP]) begin
      turn_reg <= ~(win | (win - 1'b1));
    end
  end

  reg [        2:0] issue_cmd;
  reg [QUEUE_W-1:0] issue_queue;
  always @(*) begin
    issue_cmd   = CMD_ENQ;
    issue_queue = eq_queue;
    if (issue_pop) begin
      issue_cmd   = CMD_POP;
      issue_queue = pop_queue;
    end else if (issue_host) begin
      issue_cmd   = host_cmd;
      issue_queue = host_queue;
    end else if (issue_remove) begin
      issue_cmd   = CMD_REMOVE;
      issue_queue = remove_queue;
    end else if (issue_quarantine) begin
      issue_cmd   = CMD_QUARANTINE;
      issue_queue = qr_queue;
    end
  end

  mtm_qman_engine #(
      .QUEUE_W(QUEUE_W),
      .REC_W  (REC_W),
      .ENT_W  (ENT_W)
  ) u_engine (
      .clk                 (clk),
      .rst_n               (datapath_rst_n),
      .init_done           (state_init_done),
      .issue               (issue || issue_quarantine),
      .issue_cmd           (issue_cmd),
      .issue_queue         (issue_queue),
      .issue_record        (eq_record),
      .issue_length        (eq_length),
      .issue_marked        (eq_marked),
      .issue_entry         (free_index),
      .issue_field         (host_field),
      .entry_access        (entry_access),
      .entry_en            (entry_en),
      .entry_we            (entry_we),
      .entry_addr          (entry_addr),
      .entry_wfields       (entry_wfields),
      .entry_wcheck        (entry_wcheck),
      .read_next           (read_next),
      .read_length         (read_length),
      .read_record         (read_record),
      .read_double         (read_double),
      .pc_push             (pc_push),
      .out_queue           (out_queue),
      .out_record          (out_record),
      .out_length          (out_length),
      .qe_push             (qe_push),
      .qe_push_queue       (qe_push_queue),
      .qe_push_kind        (qe_push_kind),
      .qe_push_length      (qe_push_length),
      .qe_push_length_valid(qe_push_length_valid),
      .qd_push             (qd_push),
      .qd_push_reason      (qd_push_reason),
      .return_push         (return_push),
      .return_entry        (return_entry),
      .flush_set           (flush_set),
      .remove_done         (remove_done),
      .resume_answered     (resume_answered),
      .resume_wait         (resume_wait),
      .stage_queue         (stage_queue),
      .idle                (pipeline_idle),
      .rsp_valid           (stage_rsp_valid),
      .rsp_code            (stage_rsp_code),
      .rsp_data            (stage_rsp_data),
      .count_valid         (count_valid),
      .count_queue         (ev_queue),
      .count_length        (ev_length),
      .count_marked        (count_marked),
      .entry_free          (entry_free),
      .qf_valid            (qf_valid),
      .qf_queue            (qf_queue),
      .qf_flush            (qf_flush),
      .qf_quarantine       (qf_quarantine),
      .qf_raised           (qf_raised),
      .entry_lost          (entry_error_valid),
      .entry_lost_index    (entry_error_index)
  );

  mtm_qman_entries #(
      .REC_W(REC_W),
      .ENT_W(ENT_W)
  ) u_entries (
      .clk          (clk),
      .rst_n        (datapath_rst_n),
      .init_done    (list_init_done),
      .fatal        (fatal),
      .free_count   (free_count),
      .free_valid   (free_valid),
      .free_take    (issue_enq),
      .free_index   (free_index),
      .return_push  (return_push),
      .return_entry (return_entry),
      .return_fill  (return_fill),
      .return_take  (return_take),
      .stage_access (entry_access),
      .stage_en     (entry_en),
      .stage_we     (entry_we),
      .stage_addr   (entry_addr),
      .stage_wfields(entry_wfields),
      .stage_wcheck (entry_wcheck),
      .read_next    (read_next),
      .read_length  (read_length),
      .read_record  (read_record),
      .read_double  (read_double),
      .sc_req_valid (sc_req_valid),
      .sc_req_ready (sc_req_ready),
      .sc_req_index (sc_req_index),
      .sc_rsp_valid (sc_rsp_valid),
      .sc_rsp_single(sc_rsp_single),
      .sc_rsp_double(sc_rsp_double),
      .inject_arm   (inject_arm),
      .inject_double(inject_double),
      .inject_done  (inject_done)
  );

  mtm_qman_flush #(
      .QUEUE_W(QUEUE_W)
  ) u_flush (
      .clk            (clk),
      .rst_n          (rst_n),
      .dp_rst         (dp_rst),
      .datapath_rst_n (datapath_rst_n),
      .ready          (ready),
      .host_req_valid (host_req_valid),
      .host_req_ready (host_req_ready),
      .host_req_table (host_req_table),
      .host_req_op    (host_req_op),
      .host_req_field (host_req_field),
      .host_req_index (host_req_index),
      .host_rsp_valid (host_rsp_valid),
      .host_rsp_code  (host_rsp_code),
      .host_rsp_data  (host_rsp_data),
      .host_request   (host_request),
      .host_issue     (issue_host),
      .host_cmd       (host_cmd),
      .host_queue     (host_queue),
      .host_field     (host_field),
      .flush_set      (flush_set),
      .remove_done    (remove_done),
      .resume_answered(resume_answered),
      .resume_wait    (resume_wait),
      .stage_queue    (stage_queue),
      .pipeline_idle  (pipeline_idle),
      .events_empty   (qe_fill == {FILL_W{1'b0}}),
      .stage_rsp_valid(stage_rsp_valid),
      .stage_rsp_code (stage_rsp_code),
      .stage_rsp_data (stage_rsp_data),
      .removing       (removing),
      .remove_queue   (remove_queue),
      .hold           (hold),
      .fq_block_valid (fq_block_valid),
      .fq_block_ready (fq_block_ready),
      .fq_block_queue (fq_block_queue),
      .fq_ack_valid   (fq_ack_valid),
      .fq_ack_queue   (fq_ack_queue),
      .fq_resume_valid(fq_resume_valid),
      .fq_resume_ready(fq_resume_ready),
      .fq_resume_queue(fq_resume_queue)
  );

  // Buffer the outputs
  mtm_fifo #(
      .WIDTH(QUEUE_W + REC_W + LEN_W),
      .DEPTH(FIFO_DEPTH)
  ) u_pc_fifo (
      .clk    (clk),
      .rst_n  (datapath_rst_n),
      .s_valid(pc_push),
      .s_ready(),
      .s_data ({out_queue, out_record, out_length}),
      .m_valid(pc_valid),
      .m_ready(pc_ready),
      .m_data ({pc_queue, pc_record, pc_length}),
      .count  (pc_fill)
  );

  mtm_fifo #(
      .WIDTH(`MTM_DROP_W + QUEUE_W + REC_W + LEN_W),
      .DEPTH(FIFO_DEPTH)
  ) u_qd_fifo (
      .clk    (clk),
      .rst_n  (datapath_rst_n),
      .s_valid(qd_push),
      .s_ready(),
      .s_data ({qd_push_reason, out_queue, out_record, out_length}),
      .m_valid(qd_valid),
      .m_ready(qd_ready),
      .m_data ({qd_reason, qd_queue, qd_record, qd_length}),
      .count  (qd_fill)
  );

  // Count each copy linked. A dropped copy is counted by enq, which reads its color from
  // the record when it takes the decrement from qd_*.
  assign ev_valid = count_valid;
  assign ev_kind = count_marked ? `MTM_EV_ENQ_MARKED : `MTM_EV_ENQ;
  assign ev_reason = `MTM_DROP_FLUSH;
  assign ev_color = `MTM_COLOR_GREEN;

  // Send events from a register, with a FIFO behind it for the times the scheduler waits.
  // An event goes straight into the register when the FIFO is empty, which keeps the
  // latency of a plain FIFO.
  wire [EVENT_W-1:0] event_push_data = {
    qe_push_queue, qe_push_kind, qe_push_length, qe_push_length_valid
  };
  wire event_fifo_valid;
  wire [EVENT_W-1:0] event_fifo_data;
  wire [FILL_W-1:0] event_fifo_fill;
  reg event_valid_reg;
  reg [EVENT_W-1:0] event_data_reg;
  wire event_load = !event_valid_reg || qe_ready;
  wire event_bypass = qe_push && event_load && !event_fifo_valid;

  mtm_fifo #(
      .WIDTH(EVENT_W),
      .DEPTH(EVENT_DEPTH)
  ) u_qe_fifo (
      .clk    (clk),
      .rst_n  (datapath_rst_n),
      .s_valid(qe_push && !event_bypass),
      .s_ready(),
      .s_data (event_push_data),
      .m_valid(event_fifo_valid),
      .m_ready(event_load),
      .m_data (event_fifo_data),
      .count  (event_fifo_fill)
  );

  always @(posedge clk) begin
    if (!datapath_rst_n) begin
      event_valid_reg <= 1'b0;
    end else if (event_load) begin
      event_valid_reg <= event_fifo_valid || qe_push;
    end
    if (event_load) begin
      event_data_reg <= event_fifo_valid ? event_fifo_data : event_push_data;
    end
  end

  assign qe_fill = event_fifo_fill + {{(FILL_W - 1) {1'b0}}, event_valid_reg};

  assign init_done = ready;
  assign eq_ready = issue_enq;
  assign pop_ready = issue_pop;
  assign qe_valid = event_valid_reg;
  assign {qe_queue, qe_kind, qe_length, qe_length_valid} = event_data_reg;

endmodule
