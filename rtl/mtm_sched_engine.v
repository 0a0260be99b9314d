// Scheduler engine

`include "mtm_defs.vh"

module mtm_sched_engine #(
    parameter QUEUE_W   = `MTM_QUEUE_W,
    parameter BEAM_W    = `MTM_BEAM_W,
    parameter CLASS_W   = QUEUE_W - BEAM_W,
    parameter LEN_W     = `MTM_LEN_W,
    parameter QUANTUM_W = 16,
    parameter DEFICIT_W = QUANTUM_W + 1
) (
    input wire clk,
    input wire rst_n,
    input wire dp_rst,
    input wire init_done,

    input  wire                  qe_valid,
    output wire                  qe_ready,
    input  wire [   QUEUE_W-1:0] qe_queue,
    input  wire [`MTM_QEV_W-1:0] qe_kind,
    input  wire [     LEN_W-1:0] qe_length,

    input  wire               fq_block_valid,
    output wire               fq_block_ready,
    input  wire [QUEUE_W-1:0] fq_block_queue,
    output reg                fq_ack_valid,
    output reg  [QUEUE_W-1:0] fq_ack_queue,
    input  wire               fq_resume_valid,
    output wire               fq_resume_ready,
    input  wire [QUEUE_W-1:0] fq_resume_queue,

    input  wire                    host_req_valid,
    output wire                    host_req_ready,
    input  wire [`MTM_TABLE_W-1:0] host_req_table,
    input  wire [   `MTM_OP_W-1:0] host_req_op,
    input  wire [`MTM_FIELD_W-1:0] host_req_field,
    input  wire [            15:0] host_req_index,

    input wire [(1<<QUEUE_W)-1:0] sh_queue_ok,
    input wire                    bank,
    input wire                    shadow_busy,
    input wire                    sweep_request,
    input wire [     QUEUE_W-1:0] sweep_queue,
    output wire                   ram_spare,
    output wire                   sweep_spare,
    input wire                    quantum_we,
    input wire [      BEAM_W-1:0] quantum_beam,
    input wire [   QUANTUM_W-1:0] quantum_new,

    input wire [       2*(1<<QUEUE_W)-1:0] count_reg,
    input wire [       2*(1<<QUEUE_W)-1:0] pending_reg,
    input wire [         (1<<QUEUE_W)-1:0] blocked_reg,
    input wire [          (1<<BEAM_W)-1:0] cur_valid_reg,
    input wire [  (1<<BEAM_W)*CLASS_W-1:0] cur_class_reg,
    input wire [    (1<<BEAM_W)*LEN_W-1:0] cur_head_reg,
    input wire [    (1<<BEAM_W)*LEN_W-1:0] cur_next_reg,
    input wire [  (1<<BEAM_W)*CLASS_W-1:0] cur_link_reg,
    input wire [(1<<BEAM_W)*DEFICIT_W-1:0] spendable_reg,
    input wire [(1<<BEAM_W)*QUANTUM_W-1:0] quantum_reg,
    input wire [          (1<<BEAM_W)-1:0] parked_reg,
    input wire [          (1<<BEAM_W)-1:0] turn_reg,
    input wire [          (1<<BEAM_W)-1:0] list_valid_reg,
    input wire [  (1<<BEAM_W)*CLASS_W-1:0] list_head_reg,
    input wire [  (1<<BEAM_W)*CLASS_W-1:0] list_tail_reg,
    input wire [          (1<<BEAM_W)-1:0] dirty_reg,

    input wire [(1<<BEAM_W)-1:0] event_store_vec,
    input wire [(1<<BEAM_W)-1:0] event_first_vec,
    input wire [(1<<BEAM_W)-1:0] event_join_vec,
    input wire [(1<<BEAM_W)-1:0] event_next_vec,
    input wire [(1<<BEAM_W)-1:0] event_turn_end_vec,
    input wire [(1<<BEAM_W)-1:0] event_emptied_vec,
    input wire [(1<<BEAM_W)-1:0] event_is_cur_vec,

    input wire [(1<<BEAM_W)-1:0] xoff_reg,
    input wire [(1<<BEAM_W)-1:0] busy,
    input wire                   port_busy,
    input wire                   commit_grant,
    input wire                   commit_slot,
    input wire                   commit_fire,
    input wire                   commit_mark,
    input wire [     BEAM_W-1:0] commit_beam,

    output wire               event_fire,
    output wire               block_fire,
    output wire               resume_fire,
    output wire               remove_fire,
    output wire [QUEUE_W-1:0] remove_queue,

    output wire [(1<<BEAM_W)-1:0] misplaced,
    output wire                   op_fire,
    output wire                   op_quiet,
    output wire [     BEAM_W-1:0] op_beam,
    output wire                   flush_fire,
    output wire [     BEAM_W-1:0] flush_beam,
    output wire                   flush_cur_clear,
    output wire                   flush_turn_clear,
    output wire                   eval_fire,
    output wire [     BEAM_W-1:0] eval_beam,
    output wire                   eval_cur_valid_we,
    output wire                   eval_cur_valid_next,
    output wire                   eval_turn_clear,
    output wire                   eval_list_clear,
    output wire                   eval_list_move,
    output wire                   eval_list_rotate,
    output wire [    CLASS_W-1:0] eval_list_head_next,
    output wire [    CLASS_W-1:0] eval_list_tail_next,
    output wire                   eval_dirty,
    output wire                   eval_parked,
    output wire                   eval_spendable_we,
    output wire [  DEFICIT_W-1:0] eval_spendable_next,
    output reg                    retune_apply_reg,
    output reg  [     BEAM_W-1:0] retune_beam_reg,
    output reg  [  DEFICIT_W-1:0] retune_spendable_reg,
    output wire                   retune_hold,

    output wire                 access_en,
    output wire                 access_we,
    output wire [  QUEUE_W-1:0] access_queue,
    output wire                 access_quantum_we,
    output wire                 access_deficit_we,
    output wire                 access_head_we,
    output wire                 access_next_we,
    output wire                 access_load,
    output wire                 access_host,
    output wire                 access_sweep,
    output wire                 access_weight_we,
    output wire                 access_beam_table,
    output wire [  CLASS_W-1:0] access_class,
    output wire                 save_request,
    output wire [  QUEUE_W-1:0] save_queue,
    output wire                 save_drr,
    output wire [DEFICIT_W-1:0] save_spendable,
    output wire [QUANTUM_W-1:0] save_unspent,
    output wire [    LEN_W-1:0] save_head,
    output wire [    LEN_W-1:0] save_next,
    output wire                 extra_request,
    output wire [  QUEUE_W-1:0] extra_queue,
    output wire [  CLASS_W-1:0] extra_link,

    output wire                 answer,
    output wire                 miss,
    output wire                 rsp_request,
    output reg  [`MTM_RC_W-1:0] rsp_request_code,
    output wire                 deficit_read,
    output wire [   BEAM_W-1:0] deficit_beam,
    output wire                 rsp_busy
);

  localparam NUM_QUEUES = 1 << QUEUE_W;
  localparam NUM_BEAMS = 1 << BEAM_W;

  localparam [CLASS_W:0] FIRST_DRR_CLASS = 2;
  localparam [CLASS_W-1:0] CLASS_ZERO = 0;
  localparam [CLASS_W-1:0] CLASS_ONE = 1;

  // Requesters
  localparam REQ_EVENT = 0;
  localparam REQ_FLUSH = 1;
  localparam REQ_EVAL = 2;
  localparam REQ_HOST = 3;
  localparam REQ_SWEEP = 4;
  localparam REQUESTERS = 5;

  function is_drr;
    input [CLASS_W-1:0] class_index;
    begin
      is_drr = ({1'b0, class_index} >= FIRST_DRR_CLASS);
    end
  endfunction

  reg                  pick_valid_reg;
  reg  [   BEAM_W-1:0] pick_beam_reg;
  reg                  force_valid_reg;
  reg                  force_aside_reg;
  reg  [   BEAM_W-1:0] eval_beam_reg;
  reg  [   BEAM_W-1:0] force_beam_reg;
  reg                  ack_wait_reg;
  reg                  retune_valid_reg;
  reg                  retune_sum_reg;
  reg  [QUANTUM_W-1:0] retune_old_reg;
  reg  [QUANTUM_W-1:0] retune_new_reg;
  reg  [DEFICIT_W-1:0] retune_base_reg;
  reg  [DEFICIT_W-1:0] retune_change_reg;

  // Find the beams whose current class is not the one that should send, which happens
  // when a strict class gains or loses its rate tokens, and the beams held by xoff or by
  // a current queue without tokens. A strict class with no length and one pop in flight
  // counts as empty, because the answer to the pop of its last known packet never carries
  // a length.
  wire [NUM_BEAMS-1:0] held;

  genvar beam;
  generate
    for (beam = 0; beam < NUM_BEAMS; beam = beam + 1) begin : g_view
      wire [BEAM_W-1:0] beam_id = beam;
      wire [CLASS_W-1:0] cur_class = cur_class_reg[beam*CLASS_W+:CLASS_W];
      wire [QUEUE_W-1:0] cur_queue = {beam_id, cur_class};
      wire [QUEUE_W-1:0] queue0 = {beam_id, CLASS_ZERO};
      wire [QUEUE_W-1:0] queue1 = {beam_id, CLASS_ONE};
      wire want0 = !blocked_reg[queue0] && sh_queue_ok[queue0] &&
                   (count_reg[queue0*2+:2] != 2'd0 || pending_reg[queue0*2+:2] == 2'd2);
      wire want1 = !blocked_reg[queue1] && sh_queue_ok[queue1] &&
                   (count_reg[queue1*2+:2] != 2'd0 || pending_reg[queue1*2+:2] == 2'd2);
      wire cur0 = cur_valid_reg[beam] && cur_class == CLASS_ZERO;
      wire cur1 = cur_valid_reg[beam] && cur_class == CLASS_ONE;
      wire cur_drr = cur_valid_reg[beam] && is_drr(cur_class);

      assign held[beam] = xoff_reg[beam] || !sh_queue_ok[cur_queue];
      assign misplaced[beam] = (want0 && !cur0) || (!want0 && want1 && !cur1) ||
                               (!want0 && !want1 && list_valid_reg[beam] && !cur_drr);
    end
  endgenerate

  // Pick a marked beam. The arbiter sees the marks of the previous cycle, and the pick is
  // checked against the current ones before the engine takes it.
  wire    [NUM_BEAMS-1:0] eval_request = (dirty_reg | (parked_reg & ~held) | misplaced) & ~busy;
  reg     [NUM_BEAMS-1:0] eval_request_reg;
  wire    [NUM_BEAMS-1:0] eval_grant;
  reg     [   BEAM_W-1:0] eval_grant_index;

  integer                 beam_index;
  always @(*) begin
    eval_grant_index = {BEAM_W{1'b0}};
    for (beam_index = 0; beam_index < NUM_BEAMS; beam_index = beam_index + 1) begin
      if (eval_grant[beam_index]) eval_grant_index = beam_index[BEAM_W-1:0];
    end
  end

  wire pick_ok = pick_valid_reg && eval_request[pick_beam_reg];
  wire pick_load = !pick_ok || (eval_fire && !force_valid_reg);
  wire [BEAM_W-1:0] pick_beam_next = pick_load ? eval_grant_index : pick_beam_reg;

  mtm_sched_arb #(
      .N(NUM_BEAMS)
  ) u_eval_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (eval_request_reg),
      .advance(pick_load),
      .grant  (eval_grant)
  );

  always @(posedge clk) begin
    if (!rst_n || dp_rst) begin
      eval_request_reg <= {NUM_BEAMS{1'b0}};
      pick_valid_reg   <= 1'b0;
      pick_beam_reg    <= {BEAM_W{1'b0}};
    end else begin
      eval_request_reg <= eval_request;
      if (pick_load) begin
        pick_valid_reg <= |eval_request_reg;
      end
      pick_beam_reg <= pick_beam_next;
    end
  end

  // Arbitrate among the requests as they arrive, so that no operation waits for the beam
  // checks of the others. A granted request whose beam has a read in flight loses its turn
  // and leaves the engine idle for that cycle.
  wire [BEAM_W-1:0] event_beam = qe_queue[QUEUE_W-1:CLASS_W];
  wire [BEAM_W-1:0] block_beam = fq_block_queue[QUEUE_W-1:CLASS_W];
  wire [BEAM_W-1:0] resume_beam = fq_resume_queue[QUEUE_W-1:CLASS_W];
  // A beam's weight banks sit in the deficit fields of its class 0 (bank 0) and class 1
  // (bank 1) words, which strict classes do not use
  wire host_queue_table = host_req_table == `MTM_TBL_SCHED_QUEUE;
  wire host_beam_table = host_req_table == `MTM_TBL_SCHED_BEAM;
  wire host_table_ok = host_queue_table || host_beam_table;
  wire host_index_ok = host_beam_table ? host_req_index < NUM_BEAMS : host_req_index < NUM_QUEUES;
  wire [CLASS_W-1:0] shadow_class = bank ? CLASS_ZERO : CLASS_ONE;
  wire [QUEUE_W-1:0] host_queue = host_beam_table ?
                                  {host_req_index[BEAM_W-1:0], shadow_class} :
                                  host_req_index[QUEUE_W-1:0];
  wire [BEAM_W-1:0] host_beam = host_queue[QUEUE_W-1:CLASS_W];
  wire [BEAM_W-1:0] sweep_beam = sweep_queue[QUEUE_W-1:CLASS_W];

  // Hold an answer or an arrival at the current queue of the beam being captured, other
  // than one that only brings its next length, until the decision has committed. Taken
  // in the capture cycle it would cancel the decision, and taken after the commit it
  // changes nothing that the decision read. A POP_MISS still cancels.
  wire event_held = commit_grant && event_beam == commit_beam && event_is_cur_vec[event_beam] &&
                    !event_next_vec[event_beam] && qe_kind != `MTM_QEV_POP_MISS;

  wire engine_open = init_done && !port_busy && !retune_hold;
  wire engine_free = engine_open && !commit_slot;

  // Take an event at another beam in a commit cycle, which leaves the committing beam's
  // state to the commit. The bank copy keeps the commit cycle's RAM access while it runs.
  wire slot_event = engine_open && commit_slot && !shadow_busy && !force_valid_reg &&
                    event_beam != commit_beam;

  wire [REQUESTERS-1:0] engine_request;
  assign engine_request[REQ_EVENT] = qe_valid;
  assign engine_request[REQ_FLUSH] = fq_resume_valid || (fq_block_valid && !ack_wait_reg);
  assign engine_request[REQ_EVAL]  = pick_ok;
  assign engine_request[REQ_HOST]  = host_req_valid;
  assign engine_request[REQ_SWEEP] = sweep_request;

  wire [REQUESTERS-1:0] engine_ok;
  assign engine_ok[REQ_EVENT] = !busy[event_beam] && !event_held;
  assign engine_ok[REQ_FLUSH] = fq_resume_valid ? !busy[resume_beam] : !busy[block_beam];
  assign engine_ok[REQ_EVAL]  = 1'b1;
  assign engine_ok[REQ_HOST]  = !(host_table_ok && host_index_ok && busy[host_beam]);
  assign engine_ok[REQ_SWEEP] = !busy[sweep_beam];

  // A forced evaluation takes the engine ahead of the round robin, so that the next queue
  // is loaded in time for the beam's next decision slot. One that an arrival at another
  // queue of the beam set in the grant cycle waits through the capture cycle, so that
  // the decision commits first.
  wire force_wait = force_aside_reg && commit_grant && force_beam_reg == commit_beam;
  wire force_fire = engine_free && force_valid_reg && !force_wait;
  wire [REQUESTERS-1:0] engine_grant;
  wire eval_selected = force_valid_reg || engine_grant[REQ_EVAL];
  wire shared_free = engine_free && !force_valid_reg;
  wire [REQUESTERS-1:0] shared_open = {REQUESTERS{shared_free}} |
                                      ({{(REQUESTERS - 1) {1'b0}}, slot_event} << REQ_EVENT);
  wire [REQUESTERS-1:0] shared_fires = shared_open & engine_request & engine_grant & engine_ok;
  wire host_fire = shared_fires[REQ_HOST];
  wire sweep_fire = shared_fires[REQ_SWEEP];
  wire shared_fire = |shared_fires;
  wire engine_fire = shared_fire || force_fire;

  assign event_fire = shared_fires[REQ_EVENT];
  assign flush_fire = shared_fires[REQ_FLUSH];
  assign resume_fire = flush_fire && fq_resume_valid;
  assign block_fire = flush_fire && !fq_resume_valid;
  assign eval_fire = force_fire || (shared_free && engine_grant[REQ_EVAL] && pick_ok);
  assign op_fire = engine_fire;

  mtm_rr_arb #(
      .N(REQUESTERS)
  ) u_engine_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (engine_request),
      .grant  (engine_grant),
      .advance((shared_free && (|(engine_request & engine_grant))) || event_fire)
  );

  // Leave the RAM to the bank copy in a decision's commit cycle and while nothing waits
  // for the engine. A copy read makes its beam busy for two cycles, so it is kept off a
  // beam that may be granted next: in the commit cycle it takes any beam but the
  // committing one, and in another quiet cycle only a beam with nothing to send. No
  // copy read goes in a capture cycle, because a decision captured then would commit
  // with the read in flight, and its forced evaluation does not wait for the read.
  wire engine_quiet = !force_valid_reg && !pick_valid_reg && !qe_valid &&
                      !engine_request[REQ_FLUSH] && !host_req_valid;
  wire [CLASS_W-1:0] sweep_cur_class = cur_class_reg[sweep_beam*CLASS_W+:CLASS_W];
  wire [QUEUE_W-1:0] sweep_cur_queue = {sweep_beam, sweep_cur_class};
  wire sweep_beam_live = dirty_reg[sweep_beam] ||
                         (cur_valid_reg[sweep_beam] && !xoff_reg[sweep_beam] &&
                          (count_reg[sweep_cur_queue*2+:2] != 2'd0 ||
                           pending_reg[sweep_cur_queue*2+:2] != 2'd0));
  reg sweep_beam_live_reg;
  reg sweep_beam_granted_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_beam_live_reg    <= 1'b0;
      sweep_beam_granted_reg <= 1'b0;
    end else begin
      sweep_beam_live_reg    <= sweep_beam_live;
      sweep_beam_granted_reg <= commit_beam == sweep_beam;
    end
  end

  assign ram_spare = init_done && !retune_hold && (commit_slot || engine_quiet);
  assign sweep_spare = ram_spare && !force_valid_reg && !busy[sweep_beam] &&
                       (commit_slot ? !sweep_beam_granted_reg :
                                      !sweep_beam_live_reg && !commit_grant);

  // Force the evaluation of a beam whose commit ended the turn or emptied the queue, whose
  // arrival finds it with no current queue or comes to a strict class above the current
  // one, or whose current strict class the older of two answers leaves empty, and
  // register the beam that the next evaluation reads. An event's beam waits for the round
  // robin while a force is pending or the banks are copied, because a forced evaluation
  // holds back the copy. An answer that brings a length instead leaves the forced
  // evaluation with nothing to change.
  wire event_strict = !is_drr(qe_queue[CLASS_W-1:0]);
  wire event_last = event_is_cur_vec[event_beam] && event_strict && event_first_vec[event_beam] &&
                    pending_reg[qe_queue*2+:2] == 2'd2;
  wire [CLASS_W-1:0] event_cur_class = cur_class_reg[event_beam*CLASS_W+:CLASS_W];
  wire event_above = !cur_valid_reg[event_beam] ||
                     (event_strict && qe_queue[CLASS_W-1:0] < event_cur_class);
  wire event_wake = event_store_vec[event_beam] && event_above;
  wire event_drain = (qe_kind == `MTM_QEV_POP_DONE || qe_kind == `MTM_QEV_POP_MISS) && event_last;
  wire event_force = event_fire && (event_wake || event_drain) && !force_valid_reg && !shadow_busy;
  wire force_set = (commit_fire && commit_mark) || event_force;
  wire [BEAM_W-1:0] force_beam = (commit_fire && commit_mark) ? commit_beam : event_beam;
  wire force_next = force_set || (force_valid_reg && !engine_fire);

  always @(posedge clk) begin
    if (!rst_n || dp_rst) begin
      force_valid_reg <= 1'b0;
      force_aside_reg <= 1'b0;
      force_beam_reg  <= {BEAM_W{1'b0}};
      eval_beam_reg   <= {BEAM_W{1'b0}};
    end else begin
      force_valid_reg <= force_next;
      force_aside_reg <= event_force && !event_is_cur_vec[event_beam];
      if (force_set) begin
        force_beam_reg <= force_beam;
      end
      eval_beam_reg <= force_set ? force_beam : force_next ? force_beam_reg : pick_beam_next;
    end
  end

  // Take the decisions for the event's beam
  wire [CLASS_W-1:0] event_class = qe_queue[CLASS_W-1:0];
  wire [DEFICIT_W-1:0] event_deficit = spendable_reg[event_beam*DEFICIT_W+:DEFICIT_W];
  wire event_list_valid = list_valid_reg[event_beam];
  wire [CLASS_W-1:0] event_list_head = list_head_reg[event_beam*CLASS_W+:CLASS_W];
  wire [CLASS_W-1:0] event_list_tail = list_tail_reg[event_beam*CLASS_W+:CLASS_W];
  wire [CLASS_W-1:0] event_cur_link = cur_link_reg[event_beam*CLASS_W+:CLASS_W];
  wire event_single = event_list_head == event_list_tail;
  wire event_answer = qe_kind == `MTM_QEV_POP_DONE || qe_kind == `MTM_QEV_POP_MISS;
  wire event_miss = qe_kind == `MTM_QEV_POP_MISS;
  wire event_is_cur = event_is_cur_vec[event_beam];
  wire event_store = event_store_vec[event_beam];
  wire event_join = event_join_vec[event_beam];
  wire event_turn_end = event_turn_end_vec[event_beam];
  wire event_emptied = event_emptied_vec[event_beam];
  wire event_load = event_turn_end || (event_emptied && !event_single);

  // Read the picked or forced beam
  assign eval_beam = eval_beam_reg;

  wire [QUEUE_W-1:0] eval_queue0 = {eval_beam, CLASS_ZERO};
  wire [QUEUE_W-1:0] eval_queue1 = {eval_beam, CLASS_ONE};
  wire eval_want0 = !blocked_reg[eval_queue0] && sh_queue_ok[eval_queue0] &&
                    (count_reg[eval_queue0*2+:2] != 2'd0 || pending_reg[eval_queue0*2+:2] == 2'd2);
  wire eval_want1 = !blocked_reg[eval_queue1] && sh_queue_ok[eval_queue1] &&
                    (count_reg[eval_queue1*2+:2] != 2'd0 || pending_reg[eval_queue1*2+:2] == 2'd2);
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
  wire [CLASS_W-1:0] eval_cur_link = cur_link_reg[eval_beam*CLASS_W+:CLASS_W];
  wire [QUANTUM_W-1:0] eval_quantum = quantum_reg[eval_beam*QUANTUM_W+:QUANTUM_W];
  wire [DEFICIT_W-1:0] eval_spendable = spendable_reg[eval_beam*DEFICIT_W+:DEFICIT_W];
  wire [DEFICIT_W-1:0] eval_renewed = eval_spendable +
                                      {{(DEFICIT_W - QUANTUM_W) {1'b0}}, eval_quantum};
  wire eval_turn = turn_reg[eval_beam];
  wire eval_held = held[eval_beam];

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

  wire eval_cur_drr = is_drr(eval_cur_class);
  wire eval_leave = eval_cur_blocked || (eval_cur_count == 2'd0 && eval_cur_pending != 2'd2);
  wire eval_no_fit = eval_cur_count != 2'd0 &&
                     {{(DEFICIT_W - LEN_W) {1'b0}}, eval_cur_head} > eval_spendable;
  wire eval_single = eval_list_head == eval_list_tail;
  wire eval_need_save = eval_cur_drr || (eval_cur_count != 2'd0 && !eval_cur_blocked);

  // Choose the evaluation step. Under xoff, or while the current queue has no rate
  // tokens, the steps that only a later decision would take wait: a turn that fails at
  // its start and the removal of a flushed queue. A turn
  // ended by a pop and a queue emptied by its last pop are settled now, as at that pop.
  wire eval_idle = !eval_target_valid;
  wire eval_stay = eval_target_valid && eval_cur_valid && eval_cur_class == eval_target;
  wire eval_switch = eval_target_valid && !eval_stay;
  wire eval_park = eval_stay && eval_cur_drr && eval_held &&
                   ((eval_leave && eval_cur_blocked) || (!eval_leave && eval_no_fit && !eval_turn));
  wire eval_remove = eval_stay && eval_cur_drr && !eval_park && eval_leave;
  wire eval_retry = eval_stay && eval_cur_drr && !eval_park && !eval_leave && eval_no_fit;
  wire eval_restart = eval_retry && eval_single;
  wire eval_rotate = eval_retry && !eval_single;
  wire eval_load = (eval_remove && !eval_single) || eval_rotate || eval_switch;
  wire eval_save = eval_rotate || (eval_switch && eval_cur_valid && eval_need_save);
  wire eval_mark = eval_load ||
                   (eval_restart && {{(DEFICIT_W - LEN_W) {1'b0}}, eval_cur_head} > eval_renewed);

  assign remove_fire  = eval_fire && eval_remove;
  assign remove_queue = {eval_beam, eval_list_head};

  // Read the flush queue
  wire [QUEUE_W-1:0] flush_queue = fq_resume_valid ? fq_resume_queue : fq_block_queue;
  wire [CLASS_W-1:0] flush_class = flush_queue[CLASS_W-1:0];
  wire flush_is_cur = cur_valid_reg[flush_beam] &&
                      cur_class_reg[flush_beam*CLASS_W+:CLASS_W] == flush_class;

  assign flush_beam = flush_queue[QUEUE_W-1:CLASS_W];

  // Decode the host command. Writes go to the shadow bank and wait for the copy after a
  // commit. A beam deficit is answered from its register.
  wire host_entry_ok = host_table_ok && host_index_ok;
  wire host_read = host_entry_ok && host_req_op == `MTM_OP_READ &&
                   (host_beam_table ? host_req_field == `MTM_FLD_SB_WEIGHT :
                    (host_req_field == `MTM_FLD_SQ_QUANTUM || host_req_field == `MTM_FLD_SQ_DEFICIT));
  wire host_read_deficit = host_entry_ok && host_beam_table && host_req_op == `MTM_OP_READ &&
                           host_req_field == `MTM_FLD_SB_DEFICIT;
  wire host_write_field = host_entry_ok && host_req_op == `MTM_OP_WRITE &&
                          (host_beam_table ? host_req_field == `MTM_FLD_SB_WEIGHT :
                                             host_req_field == `MTM_FLD_SQ_QUANTUM);
  wire host_write = host_write_field && !shadow_busy;

  always @(*) begin
    if (!host_table_ok) begin
      rsp_request_code = `MTM_RC_BAD_TABLE;
    end else if (!host_index_ok) begin
      rsp_request_code = `MTM_RC_BAD_INDEX;
    end else if (host_req_op == `MTM_OP_READ || host_req_op == `MTM_OP_WRITE) begin
      rsp_request_code = host_write ? `MTM_RC_OK : host_write_field ? `MTM_RC_BUSY :
                         host_read_deficit ? `MTM_RC_OK : `MTM_RC_BAD_FIELD;
    end else begin
      rsp_request_code = `MTM_RC_BAD_OP;
    end
  end

  assign rsp_request = host_fire && !host_read && !host_read_deficit;
  assign deficit_read = host_fire && host_read_deficit;
  assign deficit_beam = host_beam;
  assign rsp_busy = host_req_valid && !init_done;

  // Write the beam state, each operation naming its own beam
  assign op_beam = eval_selected ? eval_beam :
                   engine_grant[REQ_EVENT] ? event_beam :
                   engine_grant[REQ_FLUSH] ? flush_beam :
                   engine_grant[REQ_SWEEP] ? sweep_beam : host_beam;

  // An answer that only brings the current queue's next length leaves the beam's
  // decision standing
  assign op_quiet = event_fire && event_next_vec[event_beam];

  assign flush_cur_clear = fq_resume_valid && flush_is_cur;
  assign flush_turn_clear = fq_resume_valid && flush_is_cur && is_drr(flush_class);

  assign eval_cur_valid_we = eval_idle || eval_remove || eval_rotate || eval_switch;
  assign eval_cur_valid_next = eval_idle && eval_cur_valid && !eval_cur_blocked && !eval_cur_drr;
  assign eval_turn_clear = eval_remove || eval_retry;
  assign eval_list_clear = eval_remove && eval_single;
  assign eval_list_move = (eval_remove && !eval_single) || eval_rotate;
  assign eval_list_rotate = eval_rotate;
  assign eval_list_head_next = eval_cur_link;
  assign eval_list_tail_next = eval_cur_class;
  assign eval_dirty = eval_mark;
  assign eval_parked = eval_park;
  assign eval_spendable_we = eval_restart;
  assign eval_spendable_next = eval_renewed;

  // Access the scheduler queue RAM. An event for a current queue reads the next queue on
  // the list whether or not it ends the turn, so that the length test stays off the RAM
  // pins. Only a load enters the read pipeline.
  wire event_selected = !eval_selected && engine_grant[REQ_EVENT];
  wire host_selected = !eval_selected && engine_grant[REQ_HOST];
  wire event_access = event_fire && (event_store || event_is_cur);
  wire eval_access = eval_fire && eval_load;
  wire host_access = host_fire && (host_read || host_write);

  assign access_en = event_access || eval_access || host_access || sweep_fire;
  assign access_we = (event_fire && event_store) || (host_fire && host_write);
  assign access_queue = eval_selected ? {eval_beam, access_class} :
                        engine_grant[REQ_EVENT] ? (event_is_cur ? {event_beam, event_cur_link} :
                                                                qe_queue) :
                        engine_grant[REQ_SWEEP] ? sweep_queue : host_queue;
  assign access_quantum_we = host_selected && host_write && host_queue_table;
  assign access_weight_we = host_selected && host_write && host_beam_table;
  assign access_sweep = sweep_fire;
  assign access_beam_table = host_beam_table;
  assign access_deficit_we = event_selected && event_join;
  assign access_head_we = event_selected && event_store && event_first_vec[event_beam];
  assign access_next_we = event_selected && event_store && !event_first_vec[event_beam];
  assign access_load = (event_fire && event_load) || eval_access;
  assign access_host = host_fire && host_read;
  assign access_class = eval_selected ? (eval_switch ? eval_target : eval_cur_link) :
                        engine_grant[REQ_EVENT] ? event_cur_link :
                        engine_grant[REQ_SWEEP] ? sweep_queue[CLASS_W-1:0] :
                        host_queue[CLASS_W-1:0];

  // Write back the queue that a load replaces, and link a queue behind the tail
  assign save_request = (event_fire && event_turn_end) || (eval_fire && eval_save);
  assign save_queue = eval_selected ? eval_cur_queue : qe_queue;
  assign save_drr = !eval_selected || eval_cur_drr;
  assign save_spendable = eval_selected ? eval_spendable : event_deficit;
  assign save_unspent = (eval_selected && eval_switch && !eval_turn) ? eval_quantum :
                        {QUANTUM_W{1'b0}};
  assign save_head = eval_selected ? eval_cur_head : qe_length;
  assign save_next = eval_selected ? cur_next_reg[eval_beam*LEN_W+:LEN_W] : qe_length;
  assign extra_request = (event_fire && ((event_join && event_list_valid) || event_turn_end)) ||
                         (eval_fire && eval_rotate);
  assign extra_queue = eval_selected ? {eval_beam, eval_list_tail} : {event_beam, event_list_tail};
  assign extra_link = eval_selected ? eval_cur_class : event_class;

  assign answer = event_fire && event_answer;
  assign miss = event_fire && event_miss;

  // Carry the committed quantum change of a current queue whose turn has not popped
  // through three stages (take the old spendable amount and the change, add them, write
  // the sum), which keep the arithmetic off the sweep and the beam registers. The write
  // marks the beam, because the head may no longer fit. The engine and the grants wait
  // for it.
  assign retune_hold = retune_valid_reg || retune_sum_reg || retune_apply_reg;

  always @(posedge clk) begin
    if (!rst_n || dp_rst) begin
      retune_valid_reg <= 1'b0;
      retune_sum_reg   <= 1'b0;
      retune_apply_reg <= 1'b0;
    end else begin
      retune_valid_reg <= quantum_we && !turn_reg[quantum_beam];
      retune_sum_reg   <= retune_valid_reg;
      retune_apply_reg <= retune_sum_reg;
    end
    if (quantum_we) begin
      retune_beam_reg <= quantum_beam;
      retune_old_reg  <= quantum_reg[quantum_beam*QUANTUM_W+:QUANTUM_W];
      retune_new_reg  <= quantum_new;
    end
    retune_base_reg <= spendable_reg[retune_beam_reg*DEFICIT_W+:DEFICIT_W];
    retune_change_reg <= {{(DEFICIT_W - QUANTUM_W) {1'b0}}, retune_new_reg} -
                         {{(DEFICIT_W - QUANTUM_W) {1'b0}}, retune_old_reg};
    retune_spendable_reg <= retune_base_reg + retune_change_reg;
  end

  // Acknowledge a flush block
  always @(posedge clk) begin
    if (!rst_n || dp_rst) begin
      ack_wait_reg <= 1'b0;
      fq_ack_queue <= {QUEUE_W{1'b0}};
      fq_ack_valid <= 1'b0;
    end else begin
      fq_ack_valid <= 1'b0;
      if (block_fire) begin
        ack_wait_reg <= 1'b1;
        fq_ack_queue <= fq_block_queue;
      end else if (ack_wait_reg && pending_reg[fq_ack_queue*2+:2] == 2'd0) begin
        ack_wait_reg <= 1'b0;
        fq_ack_valid <= 1'b1;
      end
    end
  end

  assign qe_ready = event_fire;
  assign fq_block_ready = block_fire;
  assign fq_resume_ready = resume_fire;
  assign host_req_ready = host_fire || rsp_busy;

endmodule
