// Malaga-TM scheduler

`include "mtm_defs.vh"

module mtm_sched #(
    parameter QUEUE_W = `MTM_QUEUE_W,
    parameter BEAM_W  = `MTM_BEAM_W
) (
    input  wire clk,
    input  wire rst_n,
    input  wire dp_rst,
    output wire init_done,

    input wire [(1<<BEAM_W)-1:0] xoff,

    output wire               pop_valid,
    input  wire               pop_ready,
    output wire [QUEUE_W-1:0] pop_queue,

    input  wire                  qe_valid,
    output wire                  qe_ready,
    input  wire [   QUEUE_W-1:0] qe_queue,
    input  wire [`MTM_QEV_W-1:0] qe_kind,
    input  wire [`MTM_LEN_W-1:0] qe_length,
    input  wire                  qe_length_valid,

    input  wire               fq_block_valid,
    output wire               fq_block_ready,
    input  wire [QUEUE_W-1:0] fq_block_queue,
    output wire               fq_ack_valid,
    output wire [QUEUE_W-1:0] fq_ack_queue,
    input  wire               fq_resume_valid,
    output wire               fq_resume_ready,
    input  wire [QUEUE_W-1:0] fq_resume_queue,

    input wire                  ob_valid,
    input wire [    BEAM_W-1:0] ob_beam,
    input wire [           4:0] ob_bytes,
    input wire                  sc_valid,
    input wire [    BEAM_W-1:0] sc_beam,
    input wire [`MTM_LEN_W-1:0] sc_length,
    input wire [`MTM_LEN_W-1:0] sc_sent,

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
  localparam QUANTUM_W = 16;
  localparam DEFICIT_W = 17;
  localparam BYTES_W = 16;
  localparam OUTSTANDING = 8;
  localparam DECISION_GAP = 4;

  localparam [QUANTUM_W-1:0] QUANTUM_RESET = 16'd1500;
  localparam [BYTES_W-1:0] MAX_PKT = `MTM_MAX_PKT;
  localparam [CLASS_W:0] FIRST_DRR_CLASS = 2;
  localparam [CLASS_W-1:0] CLASS_ZERO = 0;
  localparam [CLASS_W-1:0] CLASS_ONE = 1;

  // Scheduler queue word
  localparam SQ_QUANTUM_LSB = 0;
  localparam SQ_DEFICIT_LSB = SQ_QUANTUM_LSB + QUANTUM_W;
  localparam SQ_HEAD_LSB = SQ_DEFICIT_LSB + DEFICIT_W;
  localparam SQ_NEXT_LSB = SQ_HEAD_LSB + LEN_W;
  localparam SQ_LINK_LSB = SQ_NEXT_LSB + LEN_W;
  localparam SQ_W = SQ_LINK_LSB + CLASS_W;

  localparam [SQ_W-1:0] MASK_QUANTUM = {{(SQ_W - QUANTUM_W) {1'b0}}, {QUANTUM_W{1'b1}}};
  localparam [SQ_W-1:0] MASK_DEFICIT = {{(SQ_W - DEFICIT_W) {1'b0}}, {DEFICIT_W{1'b1}}} << SQ_DEFICIT_LSB;
  localparam [SQ_W-1:0] MASK_HEAD = {{(SQ_W - LEN_W) {1'b0}}, {LEN_W{1'b1}}} << SQ_HEAD_LSB;
  localparam [SQ_W-1:0] MASK_NEXT = {{(SQ_W - LEN_W) {1'b0}}, {LEN_W{1'b1}}} << SQ_NEXT_LSB;
  localparam [SQ_W-1:0] MASK_LINK = {{(SQ_W - CLASS_W) {1'b0}}, {CLASS_W{1'b1}}} << SQ_LINK_LSB;
  localparam [SQ_W-1:0] MASK_ALL = {SQ_W{1'b1}};

  // Stage A requesters
  localparam REQ_EVENT = 0;
  localparam REQ_FLUSH = 1;
  localparam REQ_EVAL = 2;
  localparam REQ_HOST = 3;

  // Read kinds carried through stages B and C
  localparam [1:0] READ_LOAD = 2'd0;
  localparam [1:0] READ_HOST = 2'd2;

  function is_drr;
    input [CLASS_W-1:0] class_index;
    begin
      is_drr = ({1'b0, class_index} >= FIRST_DRR_CLASS);
    end
  endfunction

  // Initialization
  reg                            init_active_reg;
  reg                            init_full_reg;
  reg  [            QUEUE_W-1:0] init_index_reg;
  reg                            init_done_reg;

  // Per-queue state
  reg  [       2*NUM_QUEUES-1:0] count_reg;
  reg  [       2*NUM_QUEUES-1:0] pending_reg;
  reg  [         NUM_QUEUES-1:0] on_list_reg;
  reg  [         NUM_QUEUES-1:0] blocked_reg;

  // Per-beam state
  reg  [          NUM_BEAMS-1:0] cur_valid_reg;
  reg  [  NUM_BEAMS*CLASS_W-1:0] cur_class_reg;
  reg  [    NUM_BEAMS*LEN_W-1:0] cur_head_reg;
  reg  [    NUM_BEAMS*LEN_W-1:0] cur_next_reg;
  reg  [  NUM_BEAMS*CLASS_W-1:0] cur_link_reg;
  reg  [NUM_BEAMS*DEFICIT_W-1:0] deficit_reg;
  reg  [NUM_BEAMS*QUANTUM_W-1:0] quantum_reg;
  reg  [          NUM_BEAMS-1:0] parked_reg;
  reg  [          NUM_BEAMS-1:0] turn_reg;
  reg  [          NUM_BEAMS-1:0] list_valid_reg;
  reg  [  NUM_BEAMS*CLASS_W-1:0] list_head_reg;
  reg  [  NUM_BEAMS*CLASS_W-1:0] list_tail_reg;
  reg  [          NUM_BEAMS-1:0] dirty_reg;
  reg  [          NUM_BEAMS-1:0] xoff_reg;
  reg  [  NUM_BEAMS*BYTES_W-1:0] unfinished_reg;
  reg  [  NUM_BEAMS*BYTES_W-1:0] committed_reg;

  // Decision
  reg                            grant_valid_reg;
  reg  [             BEAM_W-1:0] grant_beam_reg;
  reg  [                    2:0] gap_reg;

  // Eval pick
  reg                            pick_valid_reg;
  reg  [             BEAM_W-1:0] pick_beam_reg;

  // Read pipeline
  reg                            b_valid_reg;
  reg  [                    1:0] b_kind_reg;
  reg  [             BEAM_W-1:0] b_beam_reg;
  reg  [            CLASS_W-1:0] b_class_reg;
  reg  [       `MTM_FIELD_W-1:0] b_field_reg;
  reg                            c_valid_reg;
  reg  [                    1:0] c_kind_reg;
  reg  [             BEAM_W-1:0] c_beam_reg;
  reg  [            CLASS_W-1:0] c_class_reg;
  reg  [       `MTM_FIELD_W-1:0] c_field_reg;
  reg  [               SQ_W-1:0] word_reg;
  wire [               SQ_W-1:0] ram_rdata;

  // Second write of a join or a turn end
  reg                            extra_valid_reg;
  reg  [            QUEUE_W-1:0] extra_queue_reg;
  reg  [            CLASS_W-1:0] extra_link_reg;

  // Write-back of the queue that a load replaces
  reg                            save_valid_reg;
  reg  [            QUEUE_W-1:0] save_queue_reg;
  reg                            save_drr_reg;
  reg  [          DEFICIT_W-1:0] save_deficit_reg;
  reg  [              LEN_W-1:0] save_head_reg;
  reg  [              LEN_W-1:0] save_next_reg;

  // Evaluation of the beam that a commit left without a sendable head
  reg                            force_valid_reg;
  reg  [             BEAM_W-1:0] force_beam_reg;

  // Flush acknowledge
  reg                            ack_wait_reg;
  reg  [            QUEUE_W-1:0] ack_queue_reg;
  reg                            ack_valid_reg;

  // Host response
  reg                            rsp_valid_reg;
  reg  [          `MTM_RC_W-1:0] rsp_code_reg;
  reg  [                   63:0] rsp_data_reg;

  // Hold the FIFOs in reset one cycle past dp_rst. The simulator judges a checker attempt by
  // the reset value at its last clock, so the FIFO hold checks would otherwise fail on a
  // transfer that the reset cut short.
  reg                            dp_rst_hold_reg;
  wire                           fifo_rst_n = rst_n & ~dp_rst & ~dp_rst_hold_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      dp_rst_hold_reg <= 1'b0;
    end else begin
      dp_rst_hold_reg <= dp_rst;
    end
  end

  // Mark beams with a read in flight
  reg     [NUM_BEAMS-1:0] busy;
  integer                 beam_index;
  always @(*) begin
    for (beam_index = 0; beam_index < NUM_BEAMS; beam_index = beam_index + 1) begin
      busy[beam_index] = (b_valid_reg && b_beam_reg == beam_index[BEAM_W-1:0]) ||
                         (c_valid_reg && c_beam_reg == beam_index[BEAM_W-1:0]);
    end
  end

  // Find each beam's candidate and eligibility
  wire [NUM_BEAMS-1:0] shaper_ok = {NUM_BEAMS{1'b1}};
  wire [NUM_BEAMS-1:0] candidate;
  wire [NUM_BEAMS-1:0] fits;
  wire [NUM_BEAMS-1:0] eligible;
  reg  [NUM_BEAMS-1:0] fits_reg;
  reg  [NUM_BEAMS-1:0] touched_reg;
  reg  [NUM_BEAMS-1:0] eligible_reg;

  genvar beam;
  generate
    for (beam = 0; beam < NUM_BEAMS; beam = beam + 1) begin : g_beam
      wire [BEAM_W-1:0] beam_id = beam;
      wire [QUEUE_W-1:0] cur_queue = {beam_id, cur_class_reg[beam*CLASS_W+:CLASS_W]};
      wire [  BYTES_W:0] demand = {1'b0, unfinished_reg[beam*BYTES_W+:BYTES_W]} +
                                  {{(BYTES_W + 1 - LEN_W) {1'b0}}, cur_head_reg[beam*LEN_W+:LEN_W]};

      assign candidate[beam] = cur_valid_reg[beam] && !dirty_reg[beam] && !parked_reg[beam] &&
                               !busy[beam] &&
                               count_reg[cur_queue*2+:2] != 2'd0 && !blocked_reg[cur_queue];
      assign fits[beam] = demand <= {1'b0, MAX_PKT};
      assign eligible[beam] = candidate[beam] && fits_reg[beam] && !touched_reg[beam] &&
                              !xoff_reg[beam] && shaper_ok[beam];
    end
  endgenerate

  // Outstanding pops, answered in pop order
  wire outstanding_in_ready;
  wire outstanding_valid;
  wire [QUEUE_W+LEN_W-1:0] outstanding_data;
  wire [QUEUE_W-1:0] outstanding_queue = outstanding_data[QUEUE_W+LEN_W-1:LEN_W];
  wire [LEN_W-1:0] outstanding_length = outstanding_data[LEN_W-1:0];
  wire pop_in_ready;
  wire [1:0] pop_fill;
  wire [3:0] outstanding_fill;

  // Add the quantum of a turn that has not popped yet
  wire [NUM_BEAMS*DEFICIT_W-1:0] spendable;
  generate
    for (beam = 0; beam < NUM_BEAMS; beam = beam + 1) begin : g_spendable
      assign spendable[beam*DEFICIT_W+:DEFICIT_W] = deficit_reg[beam*DEFICIT_W+:DEFICIT_W] +
          (turn_reg[beam] ? {DEFICIT_W{1'b0}} :
                            {{(DEFICIT_W - QUANTUM_W) {1'b0}}, quantum_reg[beam*QUANTUM_W+:QUANTUM_W]});
    end
  endgenerate

  // Commit the granted decision
  wire [QUEUE_W-1:0] commit_queue = {
    grant_beam_reg, cur_class_reg[grant_beam_reg*CLASS_W+:CLASS_W]
  };
  wire [CLASS_W-1:0] commit_class = cur_class_reg[grant_beam_reg*CLASS_W+:CLASS_W];
  wire [LEN_W-1:0] commit_length = cur_head_reg[grant_beam_reg*LEN_W+:LEN_W];
  wire [LEN_W-1:0] commit_next = cur_next_reg[grant_beam_reg*LEN_W+:LEN_W];
  wire [1:0] commit_count = count_reg[commit_queue*2+:2];
  wire [1:0] commit_pending = pending_reg[commit_queue*2+:2];
  wire [DEFICIT_W-1:0] commit_deficit = spendable[grant_beam_reg*DEFICIT_W+:DEFICIT_W] -
                                        {{(DEFICIT_W - LEN_W) {1'b0}}, commit_length};
  wire commit_fire = grant_valid_reg && eligible[grant_beam_reg] && pop_in_ready &&
                     outstanding_in_ready;
  wire commit_drr = is_drr(commit_class);
  wire commit_turn_end = commit_drr && commit_count == 2'd2 &&
                         {{(DEFICIT_W - LEN_W) {1'b0}}, commit_next} > commit_deficit;
  wire commit_emptied = commit_drr && commit_count == 2'd1 && commit_pending == 2'd0;

  // Grant one eligible beam
  wire [NUM_BEAMS-1:0] beam_grant;
  wire grant_take = init_done_reg && !grant_valid_reg && gap_reg == DECISION_GAP[2:0] &&
                    (|(eligible_reg & beam_grant));
  reg [BEAM_W-1:0] beam_grant_index;
  always @(*) begin
    beam_grant_index = {BEAM_W{1'b0}};
    for (beam_index = 0; beam_index < NUM_BEAMS; beam_index = beam_index + 1) begin
      if (beam_grant[beam_index]) beam_grant_index = beam_index[BEAM_W-1:0];
    end
  end

  mtm_rr_arb #(
      .N(NUM_BEAMS)
  ) u_beam_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (eligible_reg),
      .grant  (beam_grant),
      .advance(grant_take)
  );

  // Pick a marked beam
  wire [NUM_BEAMS-1:0] eval_request = (dirty_reg | (parked_reg & ~xoff_reg)) & ~busy;
  wire [NUM_BEAMS-1:0] eval_grant;
  reg  [   BEAM_W-1:0] eval_grant_index;
  always @(*) begin
    eval_grant_index = {BEAM_W{1'b0}};
    for (beam_index = 0; beam_index < NUM_BEAMS; beam_index = beam_index + 1) begin
      if (eval_grant[beam_index]) eval_grant_index = beam_index[BEAM_W-1:0];
    end
  end

  wire pick_ok = pick_valid_reg && eval_request[pick_beam_reg];
  wire eval_fire;
  wire pick_load = !pick_ok || (eval_fire && !force_valid_reg);

  mtm_rr_arb #(
      .N(NUM_BEAMS)
  ) u_eval_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (eval_request),
      .grant  (eval_grant),
      .advance(pick_load && (|eval_request))
  );

  // Collect stage A requests
  wire engine_free = init_done_reg && !grant_valid_reg && !extra_valid_reg && !save_valid_reg;

  wire [BEAM_W-1:0] event_beam = qe_queue[QUEUE_W-1:CLASS_W];
  wire [BEAM_W-1:0] block_beam = fq_block_queue[QUEUE_W-1:CLASS_W];
  wire [BEAM_W-1:0] resume_beam = fq_resume_queue[QUEUE_W-1:CLASS_W];
  wire host_table_ok = host_req_table == `MTM_TBL_SCHED_QUEUE;
  wire host_index_ok = host_req_index < NUM_QUEUES;
  wire [QUEUE_W-1:0] host_queue = host_req_index[QUEUE_W-1:0];
  wire [BEAM_W-1:0] host_beam = host_queue[QUEUE_W-1:CLASS_W];

  wire flush_block_request = fq_block_valid && !ack_wait_reg && !busy[block_beam];
  wire flush_resume_request = fq_resume_valid && !busy[resume_beam];
  wire [3:0] engine_request;
  assign engine_request[REQ_EVENT] = qe_valid && !busy[event_beam];
  assign engine_request[REQ_FLUSH] = flush_resume_request || flush_block_request;
  assign engine_request[REQ_EVAL] = pick_ok;
  assign engine_request[REQ_HOST] = host_req_valid &&
                                    !(host_table_ok && host_index_ok && busy[host_beam]);

  wire [3:0] engine_grant;
  // A forced evaluation takes the engine ahead of the round robin, so that the next queue
  // is loaded in time for the beam's next decision slot
  wire       engine_fire = engine_free && (force_valid_reg || (|(engine_request & engine_grant)));
  wire       shared_fire = engine_fire && !force_valid_reg;
  wire       event_fire = shared_fire && engine_grant[REQ_EVENT];
  wire       flush_fire = shared_fire && engine_grant[REQ_FLUSH];
  wire       host_fire = shared_fire && engine_grant[REQ_HOST];
  wire       resume_fire = flush_fire && flush_resume_request;
  wire       block_fire = flush_fire && !flush_resume_request;
  assign eval_fire = engine_fire && (force_valid_reg || engine_grant[REQ_EVAL]);

  mtm_rr_arb #(
      .N(4)
  ) u_engine_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (engine_request),
      .grant  (engine_grant),
      .advance(shared_fire)
  );

  // Stage A operation
  reg a_queue_we;
  reg [QUEUE_W-1:0] a_queue;
  reg [1:0] a_count;
  reg [1:0] a_pending;
  reg a_on_list;
  reg a_blocked;

  reg a_beam_we;
  reg [BEAM_W-1:0] a_beam;
  reg a_cur_valid;
  reg [LEN_W-1:0] a_cur_head;
  reg [LEN_W-1:0] a_cur_next;
  reg [CLASS_W-1:0] a_cur_link;
  reg a_turn;
  reg a_list_valid;
  reg [CLASS_W-1:0] a_list_head;
  reg [CLASS_W-1:0] a_list_tail;
  reg a_dirty;
  reg a_head_write;
  reg a_parked;
  reg a_deficit_we;
  reg [DEFICIT_W-1:0] a_deficit;
  reg a_quantum_we;

  reg a_ram_en;
  reg a_ram_we;
  reg [QUEUE_W-1:0] a_ram_addr;
  reg [SQ_W-1:0] a_ram_wdata;
  reg [SQ_W-1:0] a_ram_wmask;

  reg a_read;
  reg [1:0] a_read_kind;
  reg [CLASS_W-1:0] a_read_class;

  reg a_extra;
  reg [QUEUE_W-1:0] a_extra_queue;
  reg [CLASS_W-1:0] a_extra_link;

  reg a_save;
  reg [QUEUE_W-1:0] a_save_queue;
  reg a_save_drr;
  reg [DEFICIT_W-1:0] a_save_deficit;
  reg [LEN_W-1:0] a_save_head;
  reg [LEN_W-1:0] a_save_next;

  reg a_answer;
  reg a_miss;
  reg a_rsp;
  reg [`MTM_RC_W-1:0] a_rsp_code;

  // Read the event queue and its beam
  wire [CLASS_W-1:0] event_class = qe_queue[CLASS_W-1:0];
  wire [1:0] event_count = count_reg[qe_queue*2+:2];
  wire [1:0] event_pending = pending_reg[qe_queue*2+:2];
  wire event_cur_valid = cur_valid_reg[event_beam];
  wire [CLASS_W-1:0] event_cur_class = cur_class_reg[event_beam*CLASS_W+:CLASS_W];
  wire [QUEUE_W-1:0] event_cur_queue = {event_beam, event_cur_class};
  wire event_is_cur = event_cur_valid && event_cur_class == event_class;
  wire event_cur_idle = count_reg[event_cur_queue*2+:2] == 2'd0 &&
                        pending_reg[event_cur_queue*2+:2] == 2'd0;
  wire event_higher = !is_drr(event_class) && event_class < event_cur_class;
  wire [DEFICIT_W-1:0] event_deficit = spendable[event_beam*DEFICIT_W+:DEFICIT_W];
  wire event_answer = qe_kind == `MTM_QEV_POP_DONE || qe_kind == `MTM_QEV_POP_MISS;
  wire event_miss = qe_kind == `MTM_QEV_POP_MISS;
  wire event_append = qe_length_valid && !event_miss && event_count != 2'd2;
  wire event_join = event_append && is_drr(
      event_class
  ) && !on_list_reg[qe_queue] && !blocked_reg[qe_queue];

  // Settle a turn end or an emptied queue at the event that reveals it. The pop that
  // is still unanswered when no length is left is the one of the last known packet, so
  // its answer carries no length.
  wire [CLASS_W-1:0] event_list_head = list_head_reg[event_beam*CLASS_W+:CLASS_W];
  wire [CLASS_W-1:0] event_list_tail = list_tail_reg[event_beam*CLASS_W+:CLASS_W];
  wire [CLASS_W-1:0] event_cur_link = cur_link_reg[event_beam*CLASS_W+:CLASS_W];
  wire event_single = event_list_head == event_list_tail;
  wire event_settle = event_is_cur && is_drr(
      event_class
  ) && !blocked_reg[qe_queue] && !dirty_reg[event_beam] && !parked_reg[event_beam];
  wire event_turn_end = event_settle && turn_reg[event_beam] && !event_single && event_append &&
                        event_count == 2'd0 && {{(DEFICIT_W - LEN_W) {1'b0}}, qe_length} >
                        deficit_reg[event_beam*DEFICIT_W+:DEFICIT_W];
  wire event_emptied = event_settle && event_answer && !event_miss && !event_append &&
                       event_count == 2'd0;

  // Read the picked or forced beam
  wire [BEAM_W-1:0] eval_beam = force_valid_reg ? force_beam_reg : pick_beam_reg;
  wire [QUEUE_W-1:0] eval_queue0 = {eval_beam, CLASS_ZERO};
  wire [QUEUE_W-1:0] eval_queue1 = {eval_beam, CLASS_ONE};
  wire eval_want0 = !blocked_reg[eval_queue0] &&
                    (count_reg[eval_queue0*2+:2] != 2'd0 || pending_reg[eval_queue0*2+:2] != 2'd0);
  wire eval_want1 = !blocked_reg[eval_queue1] &&
                    (count_reg[eval_queue1*2+:2] != 2'd0 || pending_reg[eval_queue1*2+:2] != 2'd0);
  wire eval_list_valid = list_valid_reg[eval_beam];
  wire [CLASS_W-1:0] eval_list_head = list_head_reg[eval_beam*CLASS_W+:CLASS_W];
  wire [CLASS_W-1:0] eval_list_tail = list_tail_reg[eval_beam*CLASS_W+:CLASS_W];
  wire eval_cur_valid = cur_valid_reg[eval_beam];
  wire [CLASS_W-1:0] eval_cur_class = cur_class_reg[eval_beam*CLASS_W+:CLASS_W];
  wire [QUEUE_W-1:0] eval_cur_queue = {eval_beam, eval_cur_class};
  wire [1:0] eval_cur_count = count_reg[eval_cur_queue*2+:2];
  wire [1:0] eval_cur_pending = pending_reg[eval_cur_queue*2+:2];
  wire eval_cur_blocked = blocked_reg[eval_cur_queue];
  wire [LEN_W-1:0] eval_cur_head = cur_head_reg[eval_beam*LEN_W+:LEN_W];
  wire [LEN_W-1:0] eval_cur_next = cur_next_reg[eval_beam*LEN_W+:LEN_W];
  wire [CLASS_W-1:0] eval_cur_link = cur_link_reg[eval_beam*CLASS_W+:CLASS_W];
  wire [DEFICIT_W-1:0] eval_deficit = deficit_reg[eval_beam*DEFICIT_W+:DEFICIT_W];
  wire [DEFICIT_W-1:0] eval_spendable = spendable[eval_beam*DEFICIT_W+:DEFICIT_W];
  wire eval_held = xoff_reg[eval_beam];

  reg eval_target_valid;
  reg [CLASS_W-1:0] eval_target;
  always @(*) begin
    eval_target_valid = 1'b1;
    eval_target = eval_list_head;
    if (eval_want0) begin
      eval_target = CLASS_ZERO;
    end else if (eval_want1) begin
      eval_target = CLASS_ONE;
    end else if (!eval_list_valid) begin
      eval_target_valid = 1'b0;
    end
  end

  wire eval_cur_is_target = eval_cur_valid && eval_target_valid && eval_cur_class == eval_target;
  wire eval_cur_drr = is_drr(eval_cur_class);
  wire eval_leave = eval_cur_blocked || (eval_cur_count == 2'd0 && eval_cur_pending != 2'd2);
  wire eval_no_fit = eval_cur_count != 2'd0 &&
                     {{(DEFICIT_W - LEN_W) {1'b0}}, eval_cur_head} > eval_spendable;
  wire eval_single = eval_list_head == eval_list_tail;
  wire eval_need_save = eval_cur_drr || (eval_cur_count != 2'd0 && !eval_cur_blocked);

  // Read the flush queue
  wire [QUEUE_W-1:0] flush_queue = flush_resume_request ? fq_resume_queue : fq_block_queue;
  wire [BEAM_W-1:0] flush_beam = flush_queue[QUEUE_W-1:CLASS_W];
  wire [CLASS_W-1:0] flush_class = flush_queue[CLASS_W-1:0];
  wire flush_is_cur = cur_valid_reg[flush_beam] &&
                      cur_class_reg[flush_beam*CLASS_W+:CLASS_W] == flush_class;

  wire host_is_current = cur_valid_reg[host_beam] &&
                         cur_class_reg[host_beam*CLASS_W+:CLASS_W] == host_queue[CLASS_W-1:0];
  wire [SQ_W-1:0] word_of_event = ({{(SQ_W - LEN_W) {1'b0}}, qe_length} << SQ_HEAD_LSB) |
                                  ({{(SQ_W - LEN_W) {1'b0}}, qe_length} << SQ_NEXT_LSB);

  always @(*) begin
    a_queue_we = 1'b0;
    a_queue = qe_queue;
    a_count = event_count;
    a_pending = event_pending;
    a_on_list = on_list_reg[qe_queue];
    a_blocked = blocked_reg[qe_queue];

    a_beam_we = 1'b0;
    a_beam = event_beam;
    a_cur_valid = cur_valid_reg[event_beam];
    a_cur_head = cur_head_reg[event_beam*LEN_W+:LEN_W];
    a_cur_next = cur_next_reg[event_beam*LEN_W+:LEN_W];
    a_cur_link = cur_link_reg[event_beam*CLASS_W+:CLASS_W];
    a_turn = turn_reg[event_beam];
    a_list_valid = list_valid_reg[event_beam];
    a_list_head = list_head_reg[event_beam*CLASS_W+:CLASS_W];
    a_list_tail = list_tail_reg[event_beam*CLASS_W+:CLASS_W];
    a_dirty = dirty_reg[event_beam];
    a_head_write = 1'b0;
    a_parked = parked_reg[event_beam];
    a_deficit_we = 1'b0;
    a_deficit = eval_spendable;
    a_quantum_we = 1'b0;

    a_ram_en = 1'b0;
    a_ram_we = 1'b0;
    a_ram_addr = qe_queue;
    a_ram_wdata = word_of_event;
    a_ram_wmask = {SQ_W{1'b0}};

    a_read = 1'b0;
    a_read_kind = READ_LOAD;
    a_read_class = eval_target;

    a_extra = 1'b0;
    a_extra_queue = {event_beam, list_tail_reg[event_beam*CLASS_W+:CLASS_W]};
    a_extra_link = event_class;

    a_save = 1'b0;
    a_save_queue = eval_cur_queue;
    a_save_drr = 1'b1;
    a_save_deficit = eval_spendable;
    a_save_head = eval_cur_head;
    a_save_next = eval_cur_next;

    a_answer = 1'b0;
    a_miss = 1'b0;
    a_rsp = 1'b0;
    a_rsp_code = `MTM_RC_OK;

    if (event_fire) begin
      a_queue_we = 1'b1;
      a_beam_we  = 1'b1;

      // Answer a pop
      if (event_answer) begin
        a_answer  = 1'b1;
        a_pending = event_pending - 2'd1;
      end
      if (event_miss) begin
        a_miss  = 1'b1;
        a_count = 2'd0;
        a_dirty = 1'b1;
      end

      // Append the length to the queue's list
      if (event_append) begin
        a_count = event_count + 2'd1;
        if (event_is_cur) begin
          if (event_count == 2'd0) begin
            a_cur_head   = qe_length;
            a_head_write = 1'b1;
          end else begin
            a_cur_next = qe_length;
          end
          if (is_drr(
                  event_class
              ) && event_count == 2'd0 &&
                  {{(DEFICIT_W - LEN_W) {1'b0}}, qe_length} > event_deficit) begin
            a_dirty = 1'b1;
          end
        end else begin
          a_ram_en = 1'b1;
          a_ram_we = 1'b1;
          a_ram_wmask = (event_count == 2'd0) ? MASK_HEAD : MASK_NEXT;
          if (event_join) begin
            a_ram_wmask = a_ram_wmask | MASK_DEFICIT;
          end
          if (!event_cur_valid || event_higher ||
              (event_cur_idle && event_cur_class != event_class)) begin
            a_dirty = 1'b1;
          end
        end
      end

      // Join the tail of the ActiveList
      if (event_join) begin
        a_on_list   = 1'b1;
        a_list_tail = event_class;
        if (!list_valid_reg[event_beam]) begin
          a_list_valid = 1'b1;
          a_list_head = event_class;
          a_dirty = 1'b1;
        end else begin
          a_extra = 1'b1;
          a_extra_queue = {event_beam, list_tail_reg[event_beam*CLASS_W+:CLASS_W]};
          if (event_cur_valid &&
              event_cur_class == list_tail_reg[event_beam*CLASS_W+:CLASS_W]) begin
            a_cur_link = event_class;
          end
        end
      end

      // Hand the beam on from a drained queue
      if (event_answer && !event_append && !is_drr(
              event_class
          ) && event_count == 2'd0 && event_pending == 2'd1) begin
        a_dirty = 1'b1;
      end
      if (event_answer && !event_append && event_is_cur && event_count == 2'd0 &&
          event_pending == 2'd1) begin
        a_dirty = 1'b1;
      end

      // Leave the list or go to its tail, and load the next queue
      if (event_turn_end || event_emptied) begin
        a_on_list = !event_emptied;
        a_cur_valid = 1'b0;
        a_turn = 1'b0;
        a_dirty = 1'b1;
        if (event_emptied && event_single) begin
          a_list_valid = 1'b0;
        end else begin
          a_list_head = event_cur_link;
          a_ram_en = 1'b1;
          a_ram_addr = {event_beam, event_cur_link};
          a_read = 1'b1;
          a_read_class = event_cur_link;
        end
        if (event_turn_end) begin
          a_list_tail = event_class;
          a_extra = 1'b1;
          a_extra_queue = {event_beam, event_list_tail};
          a_extra_link = event_class;
          a_save = 1'b1;
          a_save_queue = qe_queue;
          a_save_deficit = deficit_reg[event_beam*DEFICIT_W+:DEFICIT_W];
          a_save_head = qe_length;
          a_save_next = qe_length;
        end
      end
    end else if (flush_fire) begin
      a_queue_we = 1'b1;
      a_beam_we = 1'b1;
      a_queue = flush_queue;
      a_count = count_reg[flush_queue*2+:2];
      a_pending = pending_reg[flush_queue*2+:2];
      a_on_list = on_list_reg[flush_queue];
      a_beam = flush_beam;
      a_cur_valid = cur_valid_reg[flush_beam];
      a_cur_head = cur_head_reg[flush_beam*LEN_W+:LEN_W];
      a_cur_next = cur_next_reg[flush_beam*LEN_W+:LEN_W];
      a_cur_link = cur_link_reg[flush_beam*CLASS_W+:CLASS_W];
      a_turn = turn_reg[flush_beam];
      a_list_valid = list_valid_reg[flush_beam];
      a_list_head = list_head_reg[flush_beam*CLASS_W+:CLASS_W];
      a_list_tail = list_tail_reg[flush_beam*CLASS_W+:CLASS_W];
      a_parked = parked_reg[flush_beam];
      a_dirty = 1'b1;
      if (resume_fire) begin
        // Forget the lengths of the emptied queue
        a_blocked = 1'b0;
        a_count   = 2'd0;
        if (flush_is_cur) begin
          a_cur_valid = 1'b0;
          if (is_drr(flush_class)) begin
            a_turn = 1'b0;
          end
        end
      end else begin
        a_blocked = 1'b1;
      end
    end else if (eval_fire) begin
      a_beam_we = 1'b1;
      a_beam = eval_beam;
      a_queue = {eval_beam, eval_list_head};
      a_count = count_reg[a_queue*2+:2];
      a_pending = pending_reg[a_queue*2+:2];
      a_on_list = on_list_reg[a_queue];
      a_blocked = blocked_reg[a_queue];
      a_cur_valid = eval_cur_valid;
      a_cur_head = eval_cur_head;
      a_cur_next = eval_cur_next;
      a_cur_link = eval_cur_link;
      a_turn = turn_reg[eval_beam];
      a_list_valid = eval_list_valid;
      a_list_head = eval_list_head;
      a_list_tail = eval_list_tail;
      a_dirty = 1'b0;
      a_parked = 1'b0;
      a_ram_addr = {eval_beam, eval_target};

      if (!eval_target_valid) begin
        // Keep an idle strict queue, so that its next arrival needs no load
        a_cur_valid = eval_cur_valid && !eval_cur_blocked && !eval_cur_drr;
      end else if (eval_cur_is_target) begin
        if (eval_cur_drr && eval_held && ((eval_leave && eval_cur_blocked) ||
                                          (!eval_leave && eval_no_fit && !turn_reg[eval_beam]))) begin
          // Under xoff, hold back the steps that only a later decision would take: a turn
          // that fails at its start and the removal of a flushed queue. A turn ended by a
          // pop and a queue emptied by its last pop are settled now, as at that pop.
          a_parked = 1'b1;
        end else if (eval_cur_drr && eval_leave) begin
          // Remove the head queue and load the next one
          a_queue_we = 1'b1;
          a_on_list = 1'b0;
          a_turn = 1'b0;
          a_cur_valid = 1'b0;
          if (eval_single) begin
            a_list_valid = 1'b0;
          end else begin
            a_list_head = eval_cur_link;
            a_ram_en = 1'b1;
            a_ram_addr = {eval_beam, eval_cur_link};
            a_read = 1'b1;
            a_read_kind = READ_LOAD;
            a_read_class = eval_cur_link;
            a_dirty = 1'b1;
          end
        end else if (eval_cur_drr && eval_no_fit) begin
          a_dirty = 1'b1;
          if (eval_single) begin
            // Spend the quantum of the only listed queue and start its next turn
            a_deficit_we = 1'b1;
            a_turn = 1'b0;
            a_dirty = {{(DEFICIT_W - LEN_W) {1'b0}}, eval_cur_head} > eval_spendable +
                {{(DEFICIT_W - QUANTUM_W) {1'b0}}, quantum_reg[eval_beam*QUANTUM_W+:QUANTUM_W]};
          end else begin
            // Move the head queue to the tail keeping its deficit, and load the next one
            a_ram_en = 1'b1;
            a_ram_addr = {eval_beam, eval_cur_link};
            a_read = 1'b1;
            a_read_class = eval_cur_link;
            a_save = 1'b1;
            a_cur_valid = 1'b0;
            a_turn = 1'b0;
            a_list_head = eval_cur_link;
            a_list_tail = eval_cur_class;
            a_extra = 1'b1;
            a_extra_queue = {eval_beam, eval_list_tail};
            a_extra_link = eval_cur_class;
          end
        end
      end else begin
        // Load the class that should send, saving the current queue after the read
        a_cur_valid = 1'b0;
        a_ram_en = 1'b1;
        a_read = 1'b1;
        a_read_kind = READ_LOAD;
        a_read_class = eval_target;
        a_dirty = 1'b1;
        a_save = eval_cur_valid && eval_need_save;
        a_save_drr = eval_cur_drr;
        a_save_deficit = eval_deficit;
      end
    end else if (host_fire) begin
      a_rsp = 1'b1;
      a_ram_addr = host_queue;
      a_ram_wdata = {{(SQ_W - QUANTUM_W) {1'b0}}, host_req_data[QUANTUM_W-1:0]};
      a_ram_wmask = MASK_QUANTUM;
      a_read_kind = READ_HOST;
      a_read_class = host_queue[CLASS_W-1:0];
      if (!host_table_ok) begin
        a_rsp_code = `MTM_RC_BAD_TABLE;
      end else if (!host_index_ok) begin
        a_rsp_code = `MTM_RC_BAD_INDEX;
      end else if (host_req_op == `MTM_OP_READ) begin
        if (host_req_field == `MTM_FLD_SQ_QUANTUM || host_req_field == `MTM_FLD_SQ_DEFICIT) begin
          a_rsp = 1'b0;
          a_ram_en = 1'b1;
          a_read = 1'b1;
        end else begin
          a_rsp_code = `MTM_RC_BAD_FIELD;
        end
      end else if (host_req_op == `MTM_OP_WRITE) begin
        if (host_req_field == `MTM_FLD_SQ_QUANTUM) begin
          a_ram_en = 1'b1;
          a_ram_we = 1'b1;
          a_quantum_we = host_is_current;
        end else begin
          a_rsp_code = `MTM_RC_BAD_FIELD;
        end
      end else begin
        a_rsp_code = `MTM_RC_BAD_OP;
      end
    end
  end

  // Apply a read in stage C
  wire [QUANTUM_W-1:0] word_quantum = word_reg[SQ_QUANTUM_LSB+:QUANTUM_W];
  wire [DEFICIT_W-1:0] word_deficit = word_reg[SQ_DEFICIT_LSB+:DEFICIT_W];
  wire [LEN_W-1:0] word_head = word_reg[SQ_HEAD_LSB+:LEN_W];
  wire [LEN_W-1:0] word_next = word_reg[SQ_NEXT_LSB+:LEN_W];
  wire [CLASS_W-1:0] word_link = word_reg[SQ_LINK_LSB+:CLASS_W];
  wire [QUEUE_W-1:0] c_queue = {c_beam_reg, c_class_reg};
  wire c_apply = c_valid_reg && c_kind_reg != READ_HOST;
  wire c_drr = is_drr(c_class_reg);
  wire c_leave = blocked_reg[c_queue] ||
                 (count_reg[c_queue*2+:2] == 2'd0 && pending_reg[c_queue*2+:2] != 2'd2);
  wire c_turn = turn_reg[c_beam_reg];
  wire [CLASS_W-1:0] c_link = (extra_valid_reg && extra_queue_reg == c_queue) ? extra_link_reg :
                              word_link;
  wire [BYTES_W:0] c_demand = {1'b0, unfinished_reg[c_beam_reg*BYTES_W+:BYTES_W]} +
                              {{(BYTES_W + 1 - LEN_W) {1'b0}}, word_head};
  wire [DEFICIT_W-1:0] c_quantum = {{(DEFICIT_W - QUANTUM_W) {1'b0}}, word_quantum};
  wire [DEFICIT_W-1:0] c_spendable = word_deficit + (c_turn ? {DEFICIT_W{1'b0}} : c_quantum);
  wire c_dirty = c_drr && (c_leave || (count_reg[c_queue*2+:2] != 2'd0 &&
                 {{(DEFICIT_W - LEN_W) {1'b0}}, word_head} > c_spendable));

  // Pick the host read result
  wire host_is_cur = cur_valid_reg[c_beam_reg] &&
                     cur_class_reg[c_beam_reg*CLASS_W+:CLASS_W] == c_class_reg;
  reg [63:0] c_host_data;
  always @(*) begin
    c_host_data = 64'd0;
    if (c_field_reg == `MTM_FLD_SQ_QUANTUM) begin
      c_host_data[QUANTUM_W-1:0] = word_quantum;
    end else if (c_drr && host_is_cur) begin
      c_host_data[DEFICIT_W-1:0] = deficit_reg[c_beam_reg*DEFICIT_W+:DEFICIT_W];
    end else if (c_drr && on_list_reg[c_queue]) begin
      c_host_data[DEFICIT_W-1:0] = word_deficit;
    end
  end

  // Register the 9,216-byte test and the eligibility that the arbiter sees, and check the
  // granted beam again at the commit. A load registers the test of the word it applies. A
  // beam whose head length an event has just written waits one cycle instead, so that its
  // registered test matches the head. A commit is followed by the decision gap, and beats
  // and closes only lower the count, which leaves a registered pass safe.
  integer touch_index;
  always @(posedge clk) begin
    if (!rst_n || dp_rst) begin
      fits_reg     <= {NUM_BEAMS{1'b0}};
      touched_reg  <= {NUM_BEAMS{1'b0}};
      eligible_reg <= {NUM_BEAMS{1'b0}};
    end else begin
      fits_reg     <= fits;
      eligible_reg <= eligible;
      for (touch_index = 0; touch_index < NUM_BEAMS; touch_index = touch_index + 1) begin
        touched_reg[touch_index] <= a_head_write && a_beam == touch_index[BEAM_W-1:0];
      end
      if (c_apply && c_kind_reg == READ_LOAD) begin
        fits_reg[c_beam_reg] <= c_demand <= {1'b0, MAX_PKT};
      end
    end
  end

  // Update per-queue state
  always @(posedge clk) begin
    if (!rst_n || dp_rst) begin
      count_reg   <= {(2 * NUM_QUEUES) {1'b0}};
      pending_reg <= {(2 * NUM_QUEUES) {1'b0}};
      on_list_reg <= {NUM_QUEUES{1'b0}};
      blocked_reg <= {NUM_QUEUES{1'b0}};
    end else begin
      if (commit_fire) begin
        count_reg[commit_queue*2+:2]   <= commit_count - 2'd1;
        pending_reg[commit_queue*2+:2] <= commit_pending + 2'd1;
      end
      if (a_queue_we) begin
        count_reg[a_queue*2+:2]   <= a_count;
        pending_reg[a_queue*2+:2] <= a_pending;
        on_list_reg[a_queue]      <= a_on_list;
        blocked_reg[a_queue]      <= a_blocked;
      end
    end
  end

  // Update per-beam state
  always @(posedge clk) begin
    if (!rst_n || dp_rst) begin
      cur_valid_reg  <= {NUM_BEAMS{1'b0}};
      cur_class_reg  <= {(NUM_BEAMS * CLASS_W) {1'b0}};
      cur_head_reg   <= {(NUM_BEAMS * LEN_W) {1'b0}};
      cur_next_reg   <= {(NUM_BEAMS * LEN_W) {1'b0}};
      cur_link_reg   <= {(NUM_BEAMS * CLASS_W) {1'b0}};
      deficit_reg    <= {(NUM_BEAMS * DEFICIT_W) {1'b0}};
      quantum_reg    <= {(NUM_BEAMS * QUANTUM_W) {1'b0}};
      parked_reg     <= {NUM_BEAMS{1'b0}};
      turn_reg       <= {NUM_BEAMS{1'b0}};
      list_valid_reg <= {NUM_BEAMS{1'b0}};
      list_head_reg  <= {(NUM_BEAMS * CLASS_W) {1'b0}};
      list_tail_reg  <= {(NUM_BEAMS * CLASS_W) {1'b0}};
      dirty_reg      <= {NUM_BEAMS{1'b0}};
    end else begin
      // Shift the list and charge the deficit at a commit
      if (commit_fire) begin
        cur_head_reg[grant_beam_reg*LEN_W+:LEN_W] <= commit_next;
        if (commit_drr) begin
          deficit_reg[grant_beam_reg*DEFICIT_W+:DEFICIT_W] <= commit_deficit;
          turn_reg[grant_beam_reg] <= 1'b1;
        end
        if (commit_turn_end || commit_emptied) begin
          dirty_reg[grant_beam_reg] <= 1'b1;
        end
      end

      if (a_beam_we) begin
        cur_valid_reg[a_beam]                  <= a_cur_valid;
        cur_head_reg[a_beam*LEN_W+:LEN_W]      <= a_cur_head;
        cur_next_reg[a_beam*LEN_W+:LEN_W]      <= a_cur_next;
        cur_link_reg[a_beam*CLASS_W+:CLASS_W]  <= a_cur_link;
        turn_reg[a_beam]                       <= a_turn;
        list_valid_reg[a_beam]                 <= a_list_valid;
        list_head_reg[a_beam*CLASS_W+:CLASS_W] <= a_list_head;
        list_tail_reg[a_beam*CLASS_W+:CLASS_W] <= a_list_tail;
        dirty_reg[a_beam]                      <= a_dirty;
        parked_reg[a_beam]                     <= a_parked;
        if (a_deficit_we) begin
          deficit_reg[a_beam*DEFICIT_W+:DEFICIT_W] <= a_deficit;
        end
      end
      if (a_quantum_we) begin
        quantum_reg[host_beam*QUANTUM_W+:QUANTUM_W] <= host_req_data[QUANTUM_W-1:0];
      end

      // Load the current queue of a beam
      if (c_apply) begin
        if (c_kind_reg == READ_LOAD) begin
          cur_valid_reg[c_beam_reg]                  <= 1'b1;
          cur_class_reg[c_beam_reg*CLASS_W+:CLASS_W] <= c_class_reg;
          cur_head_reg[c_beam_reg*LEN_W+:LEN_W]      <= word_head;
          cur_next_reg[c_beam_reg*LEN_W+:LEN_W]      <= word_next;
          cur_link_reg[c_beam_reg*CLASS_W+:CLASS_W]  <= c_link;
        end
        if (c_drr) begin
          deficit_reg[c_beam_reg*DEFICIT_W+:DEFICIT_W] <= word_deficit;
          quantum_reg[c_beam_reg*QUANTUM_W+:QUANTUM_W] <= word_quantum;
        end
        dirty_reg[c_beam_reg] <= c_dirty;
      end
    end
  end

  // Count beam bytes from changes registered one cycle earlier, which keeps ports and the
  // commit off the adders. The next decision for a beam is 6 cycles away, so the delay
  // never lets a decision see a stale count of its own.
  reg              add_valid_reg;
  reg [BEAM_W-1:0] add_beam_reg;
  reg [ LEN_W-1:0] add_length_reg;
  reg              miss_valid_reg;
  reg [BEAM_W-1:0] miss_beam_reg;
  reg [ LEN_W-1:0] miss_length_reg;
  reg              beat_valid_reg;
  reg [BEAM_W-1:0] beat_beam_reg;
  reg [       4:0] beat_bytes_reg;
  reg              close_valid_reg;
  reg [BEAM_W-1:0] close_beam_reg;
  reg [ LEN_W-1:0] close_length_reg;
  reg [ LEN_W-1:0] close_unsent_reg;

  always @(posedge clk) begin
    if (!rst_n || dp_rst) begin
      add_valid_reg   <= 1'b0;
      miss_valid_reg  <= 1'b0;
      beat_valid_reg  <= 1'b0;
      close_valid_reg <= 1'b0;
    end else begin
      add_valid_reg   <= commit_fire;
      miss_valid_reg  <= a_miss;
      beat_valid_reg  <= ob_valid;
      close_valid_reg <= sc_valid;
    end
    add_beam_reg     <= grant_beam_reg;
    add_length_reg   <= commit_length;
    miss_beam_reg    <= outstanding_queue[QUEUE_W-1:CLASS_W];
    miss_length_reg  <= outstanding_length;
    beat_beam_reg    <= ob_beam;
    beat_bytes_reg   <= ob_bytes;
    close_beam_reg   <= sc_beam;
    close_length_reg <= sc_length;
    close_unsent_reg <= sc_length - sc_sent;
  end

  generate
    for (beam = 0; beam < NUM_BEAMS; beam = beam + 1) begin : g_bytes
      wire [BEAM_W-1:0] beam_id = beam;
      wire [BYTES_W-1:0] add = (add_valid_reg && add_beam_reg == beam_id) ?
                               {{(BYTES_W - LEN_W) {1'b0}}, add_length_reg} : {BYTES_W{1'b0}};
      wire [BYTES_W-1:0] miss = (miss_valid_reg && miss_beam_reg == beam_id) ?
                                {{(BYTES_W - LEN_W) {1'b0}}, miss_length_reg} : {BYTES_W{1'b0}};
      wire [BYTES_W-1:0] beat = (beat_valid_reg && beat_beam_reg == beam_id) ?
                                {{(BYTES_W - 5) {1'b0}}, beat_bytes_reg} : {BYTES_W{1'b0}};
      wire [BYTES_W-1:0] closed = (close_valid_reg && close_beam_reg == beam_id) ?
                                  {{(BYTES_W - LEN_W) {1'b0}}, close_length_reg} : {BYTES_W{1'b0}};
      wire [BYTES_W-1:0] unsent = (close_valid_reg && close_beam_reg == beam_id) ?
                                  {{(BYTES_W - LEN_W) {1'b0}}, close_unsent_reg} : {BYTES_W{1'b0}};

      always @(posedge clk) begin
        if (!rst_n || dp_rst) begin
          unfinished_reg[beam*BYTES_W+:BYTES_W] <= {BYTES_W{1'b0}};
          committed_reg[beam*BYTES_W+:BYTES_W]  <= {BYTES_W{1'b0}};
        end else begin
          unfinished_reg[beam*BYTES_W+:BYTES_W] <= unfinished_reg[beam*BYTES_W+:BYTES_W] + add -
                                                   (miss + beat + unsent);
          committed_reg[beam*BYTES_W+:BYTES_W] <= committed_reg[beam*BYTES_W+:BYTES_W] + add -
                                                  (miss + closed);
        end
      end
    end
  endgenerate

  // Register xoff once
  always @(posedge clk) begin
    if (!rst_n) begin
      xoff_reg <= {NUM_BEAMS{1'b0}};
    end else begin
      xoff_reg <= xoff;
    end
  end

  // Space decisions
  always @(posedge clk) begin
    if (!rst_n || dp_rst) begin
      grant_valid_reg <= 1'b0;
      grant_beam_reg  <= {BEAM_W{1'b0}};
      gap_reg         <= DECISION_GAP[2:0];
    end else begin
      grant_valid_reg <= grant_take;
      if (grant_take) begin
        grant_beam_reg <= beam_grant_index;
      end
      if (commit_fire) begin
        gap_reg <= 3'd0;
      end else if (gap_reg != DECISION_GAP[2:0]) begin
        gap_reg <= gap_reg + 3'd1;
      end
    end
  end

  // Register the picked beam
  always @(posedge clk) begin
    if (!rst_n || dp_rst) begin
      pick_valid_reg <= 1'b0;
      pick_beam_reg  <= {BEAM_W{1'b0}};
    end else if (pick_load) begin
      pick_valid_reg <= |eval_request;
      pick_beam_reg  <= eval_grant_index;
    end
  end

  // Carry reads through stages B and C
  always @(posedge clk) begin
    if (!rst_n || dp_rst) begin
      b_valid_reg <= 1'b0;
      c_valid_reg <= 1'b0;
    end else begin
      b_valid_reg <= a_read;
      c_valid_reg <= b_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (a_read) begin
      b_kind_reg  <= a_read_kind;
      b_beam_reg  <= a_ram_addr[QUEUE_W-1:CLASS_W];
      b_class_reg <= a_read_class;
      b_field_reg <= host_req_field;
    end
    if (b_valid_reg) begin
      c_kind_reg  <= b_kind_reg;
      c_beam_reg  <= b_beam_reg;
      c_class_reg <= b_class_reg;
      c_field_reg <= b_field_reg;
      word_reg    <= ram_rdata;
    end
  end

  // Queue the second write
  always @(posedge clk) begin
    if (!rst_n || dp_rst) begin
      extra_valid_reg <= 1'b0;
      extra_queue_reg <= {QUEUE_W{1'b0}};
      extra_link_reg  <= {CLASS_W{1'b0}};
    end else begin
      extra_valid_reg <= a_extra || (extra_valid_reg && save_valid_reg);
      if (a_extra) begin
        extra_queue_reg <= a_extra_queue;
        extra_link_reg  <= a_extra_link;
      end
    end
  end

  // Queue the write-back, which takes the RAM in the cycle after the load's read
  always @(posedge clk) begin
    if (!rst_n || dp_rst) begin
      save_valid_reg <= 1'b0;
    end else begin
      save_valid_reg <= a_save;
    end
    if (a_save) begin
      save_queue_reg   <= a_save_queue;
      save_drr_reg     <= a_save_drr;
      save_deficit_reg <= a_save_deficit;
      save_head_reg    <= a_save_head;
      save_next_reg    <= a_save_next;
    end
  end

  // Force the evaluation of a beam whose commit ended the turn or emptied the queue
  always @(posedge clk) begin
    if (!rst_n || dp_rst) begin
      force_valid_reg <= 1'b0;
      force_beam_reg  <= {BEAM_W{1'b0}};
    end else if (commit_fire && (commit_turn_end || commit_emptied)) begin
      force_valid_reg <= 1'b1;
      force_beam_reg  <= grant_beam_reg;
    end else if (engine_fire) begin
      force_valid_reg <= 1'b0;
    end
  end

  // Acknowledge a flush block
  always @(posedge clk) begin
    if (!rst_n || dp_rst) begin
      ack_wait_reg  <= 1'b0;
      ack_queue_reg <= {QUEUE_W{1'b0}};
      ack_valid_reg <= 1'b0;
    end else begin
      ack_valid_reg <= 1'b0;
      if (block_fire) begin
        ack_wait_reg  <= 1'b1;
        ack_queue_reg <= fq_block_queue;
      end else if (ack_wait_reg && pending_reg[ack_queue_reg*2+:2] == 2'd0) begin
        ack_wait_reg  <= 1'b0;
        ack_valid_reg <= 1'b1;
      end
    end
  end

  // Answer the host
  wire host_busy_fire = host_req_valid && !init_done_reg;
  wire host_read_lost = dp_rst && ((b_valid_reg && b_kind_reg == READ_HOST) ||
                                   (c_valid_reg && c_kind_reg == READ_HOST));
  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_reg <= 1'b0;
      rsp_code_reg  <= `MTM_RC_OK;
      rsp_data_reg  <= 64'd0;
    end else begin
      rsp_valid_reg <= 1'b0;
      if (host_busy_fire || host_read_lost) begin
        rsp_valid_reg <= 1'b1;
        rsp_code_reg  <= `MTM_RC_BUSY;
        rsp_data_reg  <= 64'd0;
      end else if (c_valid_reg && c_kind_reg == READ_HOST) begin
        rsp_valid_reg <= 1'b1;
        rsp_code_reg  <= `MTM_RC_OK;
        rsp_data_reg  <= c_host_data;
      end else if (a_rsp) begin
        rsp_valid_reg <= 1'b1;
        rsp_code_reg  <= a_rsp_code;
        rsp_data_reg  <= 64'd0;
      end
    end
  end

  // Initialize the RAM
  always @(posedge clk) begin
    if (!rst_n) begin
      init_active_reg <= 1'b1;
      init_full_reg   <= 1'b1;
      init_index_reg  <= {QUEUE_W{1'b0}};
      init_done_reg   <= 1'b0;
    end else if (dp_rst) begin
      init_active_reg <= 1'b1;
      init_full_reg   <= init_full_reg && init_active_reg;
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

  // Scheduler queue RAM
  wire ram_en;
  wire ram_we;
  wire [QUEUE_W-1:0] ram_addr;
  wire [SQ_W-1:0] ram_wdata;
  wire [SQ_W-1:0] ram_wmask;

  wire [SQ_W-1:0] init_word = {{(SQ_W - QUANTUM_W) {1'b0}}, QUANTUM_RESET};
  wire [SQ_W-1:0] extra_word = {{(SQ_W - CLASS_W) {1'b0}}, extra_link_reg} << SQ_LINK_LSB;
  wire [   SQ_W-1:0] save_word = ({{(SQ_W - DEFICIT_W) {1'b0}}, save_deficit_reg} << SQ_DEFICIT_LSB) |
                                 ({{(SQ_W - LEN_W) {1'b0}}, save_head_reg} << SQ_HEAD_LSB) |
                                 ({{(SQ_W - LEN_W) {1'b0}}, save_next_reg} << SQ_NEXT_LSB);
  wire [   SQ_W-1:0] save_mask = save_drr_reg ? (MASK_DEFICIT | MASK_HEAD | MASK_NEXT) :
                                               (MASK_HEAD | MASK_NEXT);
  wire port_write = init_active_reg || save_valid_reg || extra_valid_reg;

  assign ram_en = port_write || a_ram_en;
  assign ram_we = port_write || a_ram_we;
  assign ram_addr = init_active_reg ? init_index_reg :
                    save_valid_reg ? save_queue_reg :
                    extra_valid_reg ? extra_queue_reg : a_ram_addr;
  assign ram_wdata = init_active_reg ? init_word : save_valid_reg ? save_word :
                     extra_valid_reg ? extra_word : a_ram_wdata;
  assign ram_wmask = init_active_reg ? (init_full_reg ? MASK_ALL : ~MASK_QUANTUM) :
                     save_valid_reg ? save_mask : extra_valid_reg ? MASK_LINK : a_ram_wmask;

  mtm_ram_sp #(
      .DEPTH         (NUM_QUEUES),
      .WIDTH         (SQ_W),
      .PARTIAL_WRITES(1)
  ) u_queue_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .wmask(ram_wmask),
      .rdata(ram_rdata)
  );

  // Queue pops and their answers
  mtm_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(2)
  ) u_pop_fifo (
      .clk    (clk),
      .rst_n  (fifo_rst_n),
      .s_valid(commit_fire),
      .s_ready(pop_in_ready),
      .s_data (commit_queue),
      .m_valid(pop_valid),
      .m_ready(pop_ready),
      .m_data (pop_queue),
      .count  (pop_fill)
  );

  mtm_fifo #(
      .WIDTH(QUEUE_W + LEN_W),
      .DEPTH(OUTSTANDING)
  ) u_outstanding_fifo (
      .clk    (clk),
      .rst_n  (fifo_rst_n),
      .s_valid(commit_fire),
      .s_ready(outstanding_in_ready),
      .s_data ({commit_queue, commit_length}),
      .m_valid(outstanding_valid),
      .m_ready(a_answer),
      .m_data (outstanding_data),
      .count  (outstanding_fill)
  );

  assign init_done = init_done_reg;
  assign qe_ready = event_fire;
  assign fq_block_ready = block_fire;
  assign fq_resume_ready = resume_fire;
  assign fq_ack_valid = ack_valid_reg;
  assign fq_ack_queue = ack_queue_reg;
  assign host_req_ready = host_fire || host_busy_fire;
  assign host_rsp_valid = rsp_valid_reg;
  assign host_rsp_code = rsp_code_reg;
  assign host_rsp_data = rsp_data_reg;

endmodule
