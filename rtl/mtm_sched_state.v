// Scheduler queue and beam state

`include "mtm_defs.vh"

module mtm_sched_state #(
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

    input wire                 commit_fire,
    input wire [  QUEUE_W-1:0] commit_queue,
    input wire [          1:0] commit_count,
    input wire [          1:0] commit_pending,
    input wire                 commit_drr,
    input wire                 commit_mark,
    input wire [    LEN_W-1:0] commit_next,
    input wire [DEFICIT_W-1:0] commit_deficit,
    input wire                 commit_restart,

    input wire                  event_fire,
    input wire [   QUEUE_W-1:0] event_queue,
    input wire [`MTM_QEV_W-1:0] event_kind,
    input wire                  event_length_valid,
    input wire                  block_fire,
    input wire [   QUEUE_W-1:0] block_queue,
    input wire                  resume_fire,
    input wire [   QUEUE_W-1:0] resume_queue,
    input wire                  remove_fire,
    input wire [   QUEUE_W-1:0] remove_queue,
    input wire                  quarantine_fire,
    input wire [   QUEUE_W-1:0] quarantine_queue,

    input wire [LEN_W-1:0] event_length,

    input wire              flush_fire,
    input wire [BEAM_W-1:0] flush_beam,
    input wire              flush_cur_clear,
    input wire              flush_turn_clear,

    input wire                 eval_fire,
    input wire [   BEAM_W-1:0] eval_beam,
    input wire                 eval_cur_valid_we,
    input wire                 eval_cur_valid,
    input wire                 eval_turn_clear,
    input wire                 eval_list_clear,
    input wire                 eval_list_move,
    input wire                 eval_list_rotate,
    input wire [  CLASS_W-1:0] eval_list_head,
    input wire [  CLASS_W-1:0] eval_list_tail,
    input wire                 eval_dirty,
    input wire                 eval_parked,
    input wire                 eval_spendable_we,
    input wire [DEFICIT_W-1:0] eval_spendable,

    input wire                 quantum_we,
    input wire [   BEAM_W-1:0] quantum_beam,
    input wire [QUANTUM_W-1:0] quantum,
    input wire                 retune_fire,
    input wire [   BEAM_W-1:0] retune_beam,
    input wire [DEFICIT_W-1:0] retune_spendable,

    input wire                 load_fire,
    input wire [   BEAM_W-1:0] load_beam,
    input wire [  CLASS_W-1:0] load_class,
    input wire [    LEN_W-1:0] load_head,
    input wire [    LEN_W-1:0] load_next,
    input wire [  CLASS_W-1:0] load_link,
    input wire                 load_drr,
    input wire [DEFICIT_W-1:0] load_spendable,
    input wire [QUANTUM_W-1:0] load_quantum,
    input wire                 load_dirty,

    output wire [       2*(1<<QUEUE_W)-1:0] count_reg,
    output wire [       2*(1<<QUEUE_W)-1:0] pending_reg,
    output reg  [         (1<<QUEUE_W)-1:0] on_list_reg,
    output reg  [         (1<<QUEUE_W)-1:0] blocked_reg,
    output reg  [         (1<<QUEUE_W)-1:0] quarantined_reg,
    output reg  [          (1<<BEAM_W)-1:0] cur_valid_reg,
    output reg  [  (1<<BEAM_W)*CLASS_W-1:0] cur_class_reg,
    output reg  [    (1<<BEAM_W)*LEN_W-1:0] cur_head_reg,
    output reg  [    (1<<BEAM_W)*LEN_W-1:0] cur_next_reg,
    output reg  [  (1<<BEAM_W)*CLASS_W-1:0] cur_link_reg,
    output reg  [(1<<BEAM_W)*DEFICIT_W-1:0] spendable_reg,
    output reg  [(1<<BEAM_W)*QUANTUM_W-1:0] quantum_reg,
    output reg  [          (1<<BEAM_W)-1:0] parked_reg,
    output reg  [          (1<<BEAM_W)-1:0] turn_reg,
    output reg  [          (1<<BEAM_W)-1:0] list_valid_reg,
    output reg  [  (1<<BEAM_W)*CLASS_W-1:0] list_head_reg,
    output reg  [  (1<<BEAM_W)*CLASS_W-1:0] list_tail_reg,
    output reg  [          (1<<BEAM_W)-1:0] dirty_reg,

    output wire [(1<<BEAM_W)-1:0] event_store_vec,
    output wire [(1<<BEAM_W)-1:0] event_first_vec,
    output wire [(1<<BEAM_W)-1:0] event_join_vec,
    output wire [(1<<BEAM_W)-1:0] event_next_vec,
    output wire [(1<<BEAM_W)-1:0] event_turn_end_vec,
    output wire [(1<<BEAM_W)-1:0] event_emptied_vec,
    output wire [(1<<BEAM_W)-1:0] event_is_cur_vec,
    output wire [(1<<BEAM_W)-1:0] event_mark_vec,
    output wire [(1<<BEAM_W)-1:0] event_aside_vec
);
  localparam NUM_QUEUES = 1 << QUEUE_W;
  localparam NUM_BEAMS = 1 << BEAM_W;

  localparam [CLASS_W:0] FIRST_DRR_CLASS = 2;

  // Decode the event. Each queue and each beam works out what the event would do to it
  // from its own registers, which keeps the wide selects of the event's queue off these
  // updates, and the engine takes the decisions of the event's beam from the vectors.
  wire event_answer = event_kind == `MTM_QEV_POP_DONE || event_kind == `MTM_QEV_POP_MISS;
  wire event_miss = event_kind == `MTM_QEV_POP_MISS;
  wire [BEAM_W-1:0] event_beam = event_queue[QUEUE_W-1:CLASS_W];
  wire [CLASS_W-1:0] event_class = event_queue[CLASS_W-1:0];

  // Update per-queue state, each source decoding its own queue. The engine starts nothing
  // in a commit cycle, so at most one source writes a queue's counts in a cycle. A
  // quarantine only sets flags and can meet any of them.
  reg [3*NUM_QUEUES-1:0] tally_reg;

  genvar queue;
  generate
    for (queue = 0; queue < NUM_QUEUES; queue = queue + 1) begin : g_queue
      wire [QUEUE_W-1:0] queue_id = queue;
      wire [BEAM_W-1:0] beam_id = queue_id[QUEUE_W-1:CLASS_W];
      wire [1:0] count = count_reg[queue*2+:2];
      wire [1:0] pending = pending_reg[queue*2+:2];
      wire append = event_length_valid && !event_miss && count != 2'd2;

      wire commit_here = commit_fire && commit_queue == queue_id;
      wire event_here = event_fire && event_queue == queue_id;
      wire block_here = block_fire && block_queue == queue_id;
      wire resume_here = resume_fire && resume_queue == queue_id;
      wire remove_here = remove_fire && remove_queue == queue_id;
      wire quarantine_here = quarantine_fire && quarantine_queue == queue_id;

      // Work out the next counts. At most one source changes them in a cycle.
      reg [1:0] count_next;
      reg [1:0] pending_next;

      always @(*) begin
        count_next   = count;
        pending_next = pending;
        if (commit_here) begin
          count_next   = commit_count - 2'd1;
          pending_next = commit_pending + 2'd1;
        end
        if (event_here) begin
          count_next   = event_miss ? 2'd0 : append ? count + 2'd1 : count;
          pending_next = event_answer ? pending - 2'd1 : pending;
        end
        if (resume_here) begin
          count_next = 2'd0;
        end
      end

      // Keep both counts in one 3-bit tally. Their sum never exceeds 2, so the unused
      // count of 3 stands for two pops in flight with no length.
      assign count_reg[queue*2+:2] = tally_reg[queue*3+1+:2] == 2'd3 ? 2'd0 :
                                     tally_reg[queue*3+1+:2];
      assign pending_reg[queue*2+:2] = tally_reg[queue*3+1+:2] == 2'd3 ? 2'd2 :
                                       {1'b0, tally_reg[queue*3]};

      always @(posedge clk) begin
        if (!rst_n || dp_rst) begin
          tally_reg[queue*3+:3]  <= 3'd0;
          on_list_reg[queue]     <= 1'b0;
          blocked_reg[queue]     <= 1'b0;
          quarantined_reg[queue] <= 1'b0;
        end else begin
          tally_reg[queue*3+:3] <= pending_next == 2'd2 ? 3'b110 : {count_next, pending_next[0]};
          if (event_here) begin
            on_list_reg[queue] <= event_join_vec[beam_id] ||
                                  (on_list_reg[queue] && !event_emptied_vec[beam_id]);
          end
          if (resume_here) begin
            blocked_reg[queue] <= quarantined_reg[queue];
          end
          if (block_here || quarantine_here) begin
            blocked_reg[queue] <= 1'b1;
          end
          if (quarantine_here) begin
            quarantined_reg[queue] <= 1'b1;
          end
          if (remove_here) begin
            on_list_reg[queue] <= 1'b0;
          end
        end
      end
    end
  endgenerate

  // Update per-beam state, each source decoding its own beam. A commit, an engine operation
  // and a load never meet on one beam in a cycle.
  wire [BEAM_W-1:0] commit_beam = commit_queue[QUEUE_W-1:CLASS_W];

  genvar beam;
  generate
    for (beam = 0; beam < NUM_BEAMS; beam = beam + 1) begin : g_beam
      wire [BEAM_W-1:0] beam_id = beam;
      wire [CLASS_W-1:0] cur_class = cur_class_reg[beam*CLASS_W+:CLASS_W];
      wire [CLASS_W-1:0] list_head = list_head_reg[beam*CLASS_W+:CLASS_W];
      wire [CLASS_W-1:0] list_tail = list_tail_reg[beam*CLASS_W+:CLASS_W];
      wire [QUEUE_W-1:0] cur_queue = {beam_id, cur_class};
      wire [QUEUE_W-1:0] event_here_queue = {beam_id, event_class};
      wire [1:0] event_count = count_reg[event_here_queue*2+:2];
      wire [1:0] event_pending = pending_reg[event_here_queue*2+:2];
      wire event_blocked = blocked_reg[event_here_queue];
      wire event_drr = {1'b0, event_class} >= FIRST_DRR_CLASS;
      wire event_is_cur = cur_valid_reg[beam] && event_class == cur_class;
      wire event_append = event_length_valid && !event_miss && event_count != 2'd2;
      wire event_join = event_append && event_drr && !on_list_reg[event_here_queue] &&
                        !event_blocked;
      wire event_head = event_append && event_is_cur && event_count == 2'd0;
      wire event_next = event_append && event_is_cur && event_count != 2'd0;
      wire event_store = event_append && !event_is_cur;
      wire event_long = {{(DEFICIT_W - LEN_W) {1'b0}}, event_length} >
                        spendable_reg[beam*DEFICIT_W+:DEFICIT_W];
      wire event_single = list_head == list_tail;
      wire [DEFICIT_W-1:0] event_renewed = spendable_reg[beam*DEFICIT_W+:DEFICIT_W] +
          {{(DEFICIT_W - QUANTUM_W) {1'b0}}, quantum_reg[beam*QUANTUM_W+:QUANTUM_W]};
      wire event_first = event_join && !list_valid_reg[beam];

      // Settle a turn end or an emptied queue at the event that reveals it. The pop that is
      // still unanswered when no length is left is the one of the last known packet, so its
      // answer carries no length.
      wire event_settle = event_is_cur && event_drr && !event_blocked && !dirty_reg[beam] &&
                          !parked_reg[beam];
      wire event_turn_end = event_settle && turn_reg[beam] && !event_single && event_head &&
                            event_long;
      wire event_emptied = event_settle && event_answer && !event_miss && !event_append &&
                           event_count == 2'd0;

      // Start the next turn at once when the queue is alone on its list and the new head
      // fits the new quantum, as the engine's restart would, so that the beam keeps its
      // next decision slot
      wire event_restart = event_settle && turn_reg[beam] && event_single &&
                           list_head == cur_class && event_head && event_long &&
                           {{(DEFICIT_W - LEN_W) {1'b0}}, event_length} <= event_renewed;

      // Mark the beam when its class or its list may have to change. A queue that starts
      // the list of a beam on a strict class leaves the beam unmarked, because the class
      // keeps its packet, and a class left empty makes the beam misplaced.
      wire cur_idle = count_reg[cur_queue*2+:2] == 2'd0 && pending_reg[cur_queue*2+:2] == 2'd0;
      wire event_above = !cur_valid_reg[beam] || (!event_drr && event_class < cur_class) ||
                         (cur_idle && cur_class != event_class);
      wire event_drained = event_answer && !event_append && event_count == 2'd0 &&
                           (event_drr ? event_pending == 2'd1 && event_is_cur :
                                        event_pending == 2'd2);
      wire event_mark = event_miss || (event_head && event_drr && event_long && !event_restart) ||
                        (event_store && event_above) || event_drained || event_turn_end ||
                        event_emptied;

      assign event_store_vec[beam] = event_store;
      assign event_first_vec[beam] = event_count == 2'd0;
      assign event_join_vec[beam] = event_join;
      assign event_next_vec[beam] = event_next;
      assign event_turn_end_vec[beam] = event_turn_end;
      assign event_emptied_vec[beam] = event_emptied;
      assign event_is_cur_vec[beam] = event_is_cur;
      assign event_mark_vec[beam] = event_mark;

      // Note an event that leaves a decision of the beam standing: a length stored for
      // another queue, or an answer at another queue that does not empty a strict class.
      // The length test of the current queue stays off this term.
      assign event_aside_vec[beam] = !event_is_cur &&
                                     (event_store || !(event_miss || event_drained));

      wire commit_here = commit_fire && commit_beam == beam_id;
      wire event_here = event_fire && event_beam == beam_id;
      wire flush_here = flush_fire && flush_beam == beam_id;
      wire eval_here = eval_fire && eval_beam == beam_id;
      wire quantum_here = quantum_we && quantum_beam == beam_id;
      wire retune_here = retune_fire && retune_beam == beam_id;
      wire load_here = load_fire && load_beam == beam_id;
      wire quarantine_here = quarantine_fire && quarantine_queue[QUEUE_W-1:CLASS_W] == beam_id;

      always @(posedge clk) begin
        if (!rst_n || dp_rst) begin
          cur_valid_reg[beam]                      <= 1'b0;
          cur_class_reg[beam*CLASS_W+:CLASS_W]     <= {CLASS_W{1'b0}};
          cur_head_reg[beam*LEN_W+:LEN_W]          <= {LEN_W{1'b0}};
          cur_next_reg[beam*LEN_W+:LEN_W]          <= {LEN_W{1'b0}};
          cur_link_reg[beam*CLASS_W+:CLASS_W]      <= {CLASS_W{1'b0}};
          spendable_reg[beam*DEFICIT_W+:DEFICIT_W] <= {DEFICIT_W{1'b0}};
          quantum_reg[beam*QUANTUM_W+:QUANTUM_W]   <= {QUANTUM_W{1'b0}};
          parked_reg[beam]                         <= 1'b0;
          turn_reg[beam]                           <= 1'b0;
          list_valid_reg[beam]                     <= 1'b0;
          list_head_reg[beam*CLASS_W+:CLASS_W]     <= {CLASS_W{1'b0}};
          list_tail_reg[beam*CLASS_W+:CLASS_W]     <= {CLASS_W{1'b0}};
          dirty_reg[beam]                          <= 1'b0;
        end else begin
          // Shift the list and charge the deficit at a commit
          if (commit_here) begin
            cur_head_reg[beam*LEN_W+:LEN_W] <= commit_next;
            if (commit_drr) begin
              spendable_reg[beam*DEFICIT_W+:DEFICIT_W] <= commit_deficit;
              turn_reg[beam] <= !commit_restart;
            end
            if (commit_mark) begin
              dirty_reg[beam] <= 1'b1;
            end
          end

          // Apply an event
          if (event_here) begin
            if (event_turn_end || event_emptied) begin
              cur_valid_reg[beam] <= 1'b0;
              turn_reg[beam]      <= 1'b0;
            end
            if (event_restart) begin
              spendable_reg[beam*DEFICIT_W+:DEFICIT_W] <= event_renewed;
              turn_reg[beam] <= 1'b0;
            end
            if (event_head) begin
              cur_head_reg[beam*LEN_W+:LEN_W] <= event_length;
            end
            if (event_next) begin
              cur_next_reg[beam*LEN_W+:LEN_W] <= event_length;
            end
            if (event_join && list_valid_reg[beam] && cur_valid_reg[beam] &&
                cur_class == list_tail) begin
              cur_link_reg[beam*CLASS_W+:CLASS_W] <= event_class;
            end
            if (event_first || (event_emptied && event_single)) begin
              list_valid_reg[beam] <= event_first;
            end
            if (event_first) begin
              list_head_reg[beam*CLASS_W+:CLASS_W] <= event_class;
            end
            if (event_turn_end || (event_emptied && !event_single)) begin
              list_head_reg[beam*CLASS_W+:CLASS_W] <= cur_link_reg[beam*CLASS_W+:CLASS_W];
            end
            if (event_join || event_turn_end) begin
              list_tail_reg[beam*CLASS_W+:CLASS_W] <= event_class;
            end
            if (event_mark) begin
              dirty_reg[beam] <= 1'b1;
            end
          end

          // Apply a flush block or resume
          if (flush_here) begin
            dirty_reg[beam] <= 1'b1;
            if (flush_cur_clear) begin
              cur_valid_reg[beam] <= 1'b0;
            end
            if (flush_turn_clear) begin
              turn_reg[beam] <= 1'b0;
            end
          end

          // Apply an evaluation
          if (eval_here) begin
            dirty_reg[beam]  <= eval_dirty;
            parked_reg[beam] <= eval_parked;
            if (eval_cur_valid_we) begin
              cur_valid_reg[beam] <= eval_cur_valid;
            end
            if (eval_turn_clear) begin
              turn_reg[beam] <= 1'b0;
            end
            if (eval_list_clear) begin
              list_valid_reg[beam] <= 1'b0;
            end
            if (eval_list_move) begin
              list_head_reg[beam*CLASS_W+:CLASS_W] <= eval_list_head;
            end
            if (eval_list_rotate) begin
              list_tail_reg[beam*CLASS_W+:CLASS_W] <= eval_list_tail;
            end
            if (eval_spendable_we) begin
              spendable_reg[beam*DEFICIT_W+:DEFICIT_W] <= eval_spendable;
            end
          end

          // Apply a committed quantum and its change to a turn that has not popped
          if (quantum_here) begin
            quantum_reg[beam*QUANTUM_W+:QUANTUM_W] <= quantum;
          end
          if (retune_here) begin
            spendable_reg[beam*DEFICIT_W+:DEFICIT_W] <= retune_spendable;
            dirty_reg[beam] <= 1'b1;
          end

          // Load the current queue
          if (load_here) begin
            cur_valid_reg[beam]                  <= 1'b1;
            cur_class_reg[beam*CLASS_W+:CLASS_W] <= load_class;
            cur_head_reg[beam*LEN_W+:LEN_W]      <= load_head;
            cur_next_reg[beam*LEN_W+:LEN_W]      <= load_next;
            cur_link_reg[beam*CLASS_W+:CLASS_W]  <= load_link;
            dirty_reg[beam]                      <= load_dirty;
            if (load_drr) begin
              spendable_reg[beam*DEFICIT_W+:DEFICIT_W] <= load_spendable;
              quantum_reg[beam*QUANTUM_W+:QUANTUM_W]   <= load_quantum;
            end
          end

          // Mark the beam of a quarantined queue, after every other source so that the
          // mark is never lost
          if (quarantine_here) begin
            dirty_reg[beam] <= 1'b1;
          end
        end
      end
    end
  endgenerate

endmodule
