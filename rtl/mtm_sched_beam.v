// Scheduler beam decisions

`include "mtm_defs.vh"

module mtm_sched_beam #(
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

    input wire [(1<<BEAM_W)-1:0] xoff,

    input wire [(1<<QUEUE_W)-1:0] sh_queue_ok,
    input wire [ (1<<BEAM_W)-1:0] sh_cir_ok,
    input wire [ (1<<BEAM_W)-1:0] sh_pir_ok,
    input wire                    sh_link_ok,

    input wire [       2*(1<<QUEUE_W)-1:0] count_reg,
    input wire [       2*(1<<QUEUE_W)-1:0] pending_reg,
    input wire [         (1<<QUEUE_W)-1:0] blocked_reg,
    input wire [          (1<<BEAM_W)-1:0] cur_valid_reg,
    input wire [  (1<<BEAM_W)*CLASS_W-1:0] cur_class_reg,
    input wire [    (1<<BEAM_W)*LEN_W-1:0] cur_head_reg,
    input wire [    (1<<BEAM_W)*LEN_W-1:0] cur_next_reg,
    input wire [(1<<BEAM_W)*DEFICIT_W-1:0] spendable_reg,
    input wire [(1<<BEAM_W)*QUANTUM_W-1:0] quantum_reg,
    input wire [  (1<<BEAM_W)*CLASS_W-1:0] list_head_reg,
    input wire [  (1<<BEAM_W)*CLASS_W-1:0] list_tail_reg,
    input wire [          (1<<BEAM_W)-1:0] parked_reg,
    input wire [          (1<<BEAM_W)-1:0] dirty_reg,

    input wire [(1<<BEAM_W)-1:0] reading_vec,
    input wire [(1<<BEAM_W)-1:0] misplaced,
    input wire                   op_fire,
    input wire                   op_quiet,
    input wire [     BEAM_W-1:0] op_beam,
    input wire                   event_fire,
    input wire [     BEAM_W-1:0] event_beam,
    input wire [(1<<BEAM_W)-1:0] event_mark_vec,
    input wire [(1<<BEAM_W)-1:0] event_aside_vec,
    input wire [(1<<BEAM_W)-1:0] event_join_vec,
    input wire                   quiet_answer,
    input wire [      LEN_W-1:0] quiet_length,
    input wire                   load_fire,
    input wire [     BEAM_W-1:0] load_beam,
    input wire [    CLASS_W-1:0] load_class,
    input wire [      LEN_W-1:0] load_head,
    input wire                   load_dirty,
    input wire                   early_fire,
    input wire [     BEAM_W-1:0] early_beam,
    input wire [    CLASS_W-1:0] early_class,
    input wire [      LEN_W-1:0] early_head,
    input wire                   hold,
    input wire                   retune_fire,
    input wire [     BEAM_W-1:0] retune_beam,
    input wire                   pop_in_ready,
    input wire                   outstanding_in_ready,
    input wire                   quarantine_fire,
    input wire [    QUEUE_W-1:0] quarantine_queue,

    input wire                 weight_we,
    input wire [   BEAM_W-1:0] weight_beam,
    input wire [QUANTUM_W-1:0] weight,

    input wire              miss_fire,
    input wire [BEAM_W-1:0] miss_beam,
    input wire [ LEN_W-1:0] miss_length,
    input wire              ob_valid,
    input wire [BEAM_W-1:0] ob_beam,
    input wire [       4:0] ob_bytes,
    input wire              sc_valid,
    input wire [BEAM_W-1:0] sc_beam,
    input wire [ LEN_W-1:0] sc_length,
    input wire [ LEN_W-1:0] sc_sent,

    output reg  [          (1<<BEAM_W)-1:0] xoff_reg,
    output reg                              grant_valid_reg,
    output reg                              slot_valid_reg,
    output wire                             commit_fire,
    output wire [               BEAM_W-1:0] commit_beam,
    output wire [              QUEUE_W-1:0] commit_queue,
    output wire [                LEN_W-1:0] commit_length,
    output wire [                LEN_W-1:0] commit_next,
    output wire [                      1:0] commit_count,
    output wire [                      1:0] commit_pending,
    output wire                             commit_drr,
    output wire [            DEFICIT_W-1:0] commit_deficit,
    output wire                             commit_mark,
    output wire                             commit_restart,
    output reg  [(1<<BEAM_W)*DEFICIT_W-1:0] beam_deficit_reg,

    output wire               dc_valid,
    output wire [QUEUE_W-1:0] dc_queue,
    output wire [  LEN_W-1:0] dc_length
);

  localparam NUM_BEAMS = 1 << BEAM_W;
  localparam BYTES_W = LEN_W;
  localparam DECISION_GAP = 3;

  localparam [BYTES_W-1:0] MAX_PKT = `MTM_MAX_PKT;
  localparam [CLASS_W:0] FIRST_DRR_CLASS = 2;
  localparam [QUANTUM_W-1:0] WEIGHT_RESET = 16'd1500;

  reg  [  NUM_BEAMS*BYTES_W-1:0] unfinished_reg;
  reg  [                    2:0] gap_reg;

  // Beam weighted DRR state
  reg  [NUM_BEAMS*QUANTUM_W-1:0] weight_reg;
  reg  [          NUM_BEAMS-1:0] beam_turn_reg;
  reg  [             BEAM_W-1:0] pir_beam_reg;
  wire [          NUM_BEAMS-1:0] pir_from = {NUM_BEAMS{1'b1}} << pir_beam_reg;

  // Find each beam's candidate and eligibility
  wire [          NUM_BEAMS-1:0] fits;
  wire [          NUM_BEAMS-1:0] eligible;
  wire [          NUM_BEAMS-1:0] eligible_kept;
  wire [          NUM_BEAMS-1:0] backlogged;
  wire [          NUM_BEAMS-1:0] settle_free;
  wire [          NUM_BEAMS-1:0] settling;
  wire [          NUM_BEAMS-1:0] fit_turn;
  wire [          NUM_BEAMS-1:0] fit_new;
  wire [NUM_BEAMS*DEFICIT_W-1:0] renewed;
  reg  [          NUM_BEAMS-1:0] eligible_reg;
  reg  [          NUM_BEAMS-1:0] settling_reg;
  reg  [          NUM_BEAMS-1:0] fit_turn_reg;
  reg  [          NUM_BEAMS-1:0] fit_new_reg;
  reg  [          NUM_BEAMS-1:0] arriving_reg;

  genvar beam;
  generate
    for (beam = 0; beam < NUM_BEAMS; beam = beam + 1) begin : g_eligible
      wire [BEAM_W-1:0] beam_id = beam;
      wire [QUEUE_W-1:0] cur_queue = {beam_id, cur_class_reg[beam*CLASS_W+:CLASS_W]};
      wire [LEN_W-1:0] head = cur_head_reg[beam*LEN_W+:LEN_W];
      wire [BYTES_W:0] demand = {1'b0, unfinished_reg[beam*BYTES_W+:BYTES_W]} +
                                {{(BYTES_W + 1 - LEN_W) {1'b0}}, head};
      wire reading = reading_vec[beam];
      wire candidate_kept = cur_valid_reg[beam] && !parked_reg[beam] && !reading &&
                            count_reg[cur_queue*2+:2] != 2'd0 && !blocked_reg[cur_queue] &&
                            sh_queue_ok[cur_queue];
      wire candidate = candidate_kept && !dirty_reg[beam] && !misplaced[beam];
      wire [DEFICIT_W-1:0] deficit = beam_deficit_reg[beam*DEFICIT_W+:DEFICIT_W];
      wire [(1<<CLASS_W)-1:0] queue_backlogged;
      wire [(1<<CLASS_W)-1:0] queue_known;

      genvar class_index;
      for (
          class_index = 0; class_index < (1 << CLASS_W); class_index = class_index + 1
      ) begin : g_class
        localparam QUEUE = beam * (1 << CLASS_W) + class_index;
        // Count an unanswered pop of a blocked queue, which keeps the beam backlogged
        // until the answer shows the queue empty
        assign queue_backlogged[class_index] = pending_reg[QUEUE*2+:2] != 2'd0 ||
            (!blocked_reg[QUEUE] && count_reg[QUEUE*2+:2] != 2'd0);

        // Note a queue with a known length or with an answer that can bring one
        assign queue_known[class_index] = pending_reg[QUEUE*2+:2] == 2'd2 ||
            (!blocked_reg[QUEUE] && count_reg[QUEUE*2+:2] != 2'd0);
      end

      assign fits[beam] = demand <= {1'b0, MAX_PKT};
      assign eligible[beam] = candidate && fits[beam] && !xoff_reg[beam] && sh_link_ok;
      assign eligible_kept[beam] = candidate_kept && fits[beam] && !xoff_reg[beam] && sh_link_ok;
      assign backlogged[beam] = |queue_backlogged;

      // Find a beam whose current queue has a pop in flight and no known length. The answer
      // to the older of two pops can bring the next length, and the answer to a lone pop
      // lets a DRR queue leave its list. A strict class with a lone pop is empty already
      // and moves at its commit.
      wire cur_drr = {1'b0, cur_class_reg[beam*CLASS_W+:CLASS_W]} >= FIRST_DRR_CLASS;
      wire answer_due = cur_valid_reg[beam] && count_reg[cur_queue*2+:2] == 2'd0 &&
                        (pending_reg[cur_queue*2+:2] == 2'd2 ||
                         (cur_drr && pending_reg[cur_queue*2+:2] == 2'd1)) &&
                        !blocked_reg[cur_queue] && sh_queue_ok[cur_queue];

      // Find a beam that the engine has still to settle. A beam marked for the engine may
      // need several evaluations, one quantum each, before its DRR head fits. A parked beam
      // whose hold has lifted waits for its evaluation, a beam with a strict class about to
      // change for its move, and a beam with a read in flight for the read.
      wire unparked = parked_reg[beam] && sh_queue_ok[cur_queue];
      wire unsettled = dirty_reg[beam] || unparked || misplaced[beam] || reading;

      // Leave out a beam whose backlog is only the last pops of its queues. Their answers
      // carry no length, so the beam leaves the ring with them unless a packet arrives
      // first, and waiting for them would only hold the PIR tier.
      wire ending = !(|queue_known);
      wire load_here = load_fire && load_beam == beam_id;
      wire arrive_here = event_fire && event_beam == beam_id && ending;
      wire unsettled_arrival = arriving_reg[beam] && !ending && !load_here &&
                               (dirty_reg[beam] || reading || misplaced[beam]);

      // Keep a beam that had nothing left to choose out of the look until the engine has
      // settled it after an arrival. Its candidate is unknown until then, and waiting for it
      // would cost the PIR tier the cycles of the evaluation and the read. An event that
      // brings no length leaves the beam ending, which clears the mark in the next cycle.
      always @(posedge clk) begin
        if (!rst_n || dp_rst) begin
          arriving_reg[beam] <= 1'b0;
        end else begin
          arriving_reg[beam] <= arrive_here || unsettled_arrival;
        end
      end

      // Let the beam settle again from the cycle of its early read, because the candidate
      // registered there can be an interim queue of a DRR walk
      wire early_here = early_fire && early_beam == beam_id;
      wire arriving = arriving_reg[beam] && !load_here && !early_here;
      assign settle_free[beam] = backlogged[beam] && !xoff_reg[beam] && sh_link_ok && !ending &&
                                 !arriving;
      assign settling[beam] = settle_free[beam] && (unsettled || answer_due);

      assign renewed[beam*DEFICIT_W+:DEFICIT_W] = deficit +
          {{(DEFICIT_W - QUANTUM_W) {1'b0}}, weight_reg[beam*QUANTUM_W+:QUANTUM_W]};
      assign fit_turn[beam] = {{(DEFICIT_W - LEN_W) {1'b0}}, head} <= deficit;
      assign fit_new[beam] = {{(DEFICIT_W - LEN_W) {1'b0}}, head} <=
                             renewed[beam*DEFICIT_W+:DEFICIT_W];
    end
  endgenerate

  // Register the eligibility that the arbiters see. A load registers the tests of the
  // queue it applies, one cycle ahead of the beam's own registers, so that a turn change
  // at a pop costs no decision slot. A load that registers the beam eligible also ends its
  // settling, so that a final candidate that does not fit is passed over without a wait.
  // A new weight leaves the registered fit a cycle old, and a quantum change of the bank
  // copy marks the beam only as the grants resume, so both make the beam settle at once.
  // The capture cycle checks the beam's own eligibility again. A commit is followed by the
  // decision gap, and beats and closes only lower the count, which leaves a registered
  // pass safe.
  wire [BYTES_W:0] load_demand = {1'b0, unfinished_reg[load_beam*BYTES_W+:BYTES_W]} +
                                 {{(BYTES_W + 1 - LEN_W) {1'b0}}, load_head};
  wire load_fits = load_demand <= {1'b0, MAX_PKT};
  wire [DEFICIT_W-1:0] load_length = {{(DEFICIT_W - LEN_W) {1'b0}}, load_head};

  // Register the same tests one cycle earlier, which lets the arbiters grant the beam in
  // the cycle that its load applies. The tests of the head against the 9,216 bytes and
  // the deficit are left to the capture cycle, which keeps the RAM's output off the adders
  // here and costs a cancelled grant when one of them fails.
  wire [DEFICIT_W-1:0] early_length = {{(DEFICIT_W - LEN_W) {1'b0}}, early_head};

  // Find a weight write that changes the weight
  wire weight_changed = weight_we && weight != weight_reg[weight_beam*QUANTUM_W+:QUANTUM_W];

  integer beam_index;
  always @(posedge clk) begin
    if (!rst_n || dp_rst) begin
      fit_turn_reg <= {NUM_BEAMS{1'b0}};
      fit_new_reg  <= {NUM_BEAMS{1'b0}};
    end else begin
      fit_turn_reg <= fit_turn;
      fit_new_reg  <= fit_new;
      if (early_fire) begin
        fit_turn_reg[early_beam]    <= early_length <=
                                       beam_deficit_reg[early_beam*DEFICIT_W+:DEFICIT_W];
        fit_new_reg[early_beam] <= early_length <= renewed[early_beam*DEFICIT_W+:DEFICIT_W];
      end
      if (load_fire) begin
        fit_turn_reg[load_beam] <= load_length <= beam_deficit_reg[load_beam*DEFICIT_W+:DEFICIT_W];
        fit_new_reg[load_beam]  <= load_length <= renewed[load_beam*DEFICIT_W+:DEFICIT_W];
      end
    end
  end

  // Register each beam's eligibility and settling from its own terms. Selecting the bits
  // of the early, load, weight or retune beam through its index would put a multiplexer
  // of every queue behind the tests, which is the longest path into these registers.
  // In the capture cycle of a decision, the granted beam ignores its mark and a wrong
  // class when an event at another of its queues set them in the grant cycle.
  wire [NUM_BEAMS-1:0] kept_vec;

  generate
    for (beam = 0; beam < NUM_BEAMS; beam = beam + 1) begin : g_settling
      wire [BEAM_W-1:0] beam_id = beam;
      wire [QUEUE_W-1:0] early_queue = {beam_id, early_class};
      wire [QUEUE_W-1:0] load_queue = {beam_id, load_class};
      wire early_here = early_fire && early_beam == beam_id;
      wire load_here = load_fire && load_beam == beam_id;
      wire retune_here = retune_fire && retune_beam == beam_id;
      wire change_here = (weight_changed && weight_beam == beam_id) || retune_here;
      wire beam_open = !parked_reg[beam] && !xoff_reg[beam] && sh_link_ok;
      wire early_eligible = beam_open && !blocked_reg[early_queue] &&
                            count_reg[early_queue*2+:2] != 2'd0 && sh_queue_ok[early_queue];
      wire load_eligible = beam_open && !load_dirty && load_fits && !blocked_reg[load_queue] &&
                           count_reg[load_queue*2+:2] != 2'd0 && sh_queue_ok[load_queue];

      // Select the late beam terms last, behind one multiplexer
      wire eligible_other = retune_here || load_here || early_here;
      wire eligible_value = !retune_here && (load_here ? load_eligible : early_eligible);
      wire settling_value = change_here ? settle_free[beam] : !load_eligible;
      wire settling_keep = change_here || !load_here;

      always @(posedge clk) begin
        if (!rst_n || dp_rst) begin
          eligible_reg[beam] <= 1'b0;
        end else begin
          eligible_reg[beam] <= eligible_other ? eligible_value :
                                eligible[beam] || (kept_vec[beam] && eligible_kept[beam]);
        end
      end

      always @(posedge clk) begin
        if (!rst_n || dp_rst) begin
          settling_reg[beam] <= 1'b0;
        end else if (change_here) begin
          settling_reg[beam] <= settling_value;
        end else begin
          settling_reg[beam] <= settling[beam] && (settling_keep || settling_value);
        end
      end
    end
  endgenerate

  // Register xoff and the shaper's tier bits once
  reg [NUM_BEAMS-1:0] cir_ok_reg;
  reg [NUM_BEAMS-1:0] pir_ok_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      xoff_reg   <= {NUM_BEAMS{1'b0}};
      cir_ok_reg <= {NUM_BEAMS{1'b0}};
      pir_ok_reg <= {NUM_BEAMS{1'b0}};
    end else begin
      xoff_reg   <= xoff;
      cir_ok_reg <= sh_cir_ok;
      pir_ok_reg <= sh_pir_ok;
    end
  end

  // Take the CIR tier round robin
  wire [NUM_BEAMS-1:0] cir_request = eligible_reg & cir_ok_reg;
  wire [NUM_BEAMS-1:0] pir_request = eligible_reg & pir_ok_reg;
  wire [NUM_BEAMS-1:0] cir_grant;
  wire                 cir_any = |cir_request;
  wire                 grant_take;

  mtm_sched_arb #(
      .N(NUM_BEAMS)
  ) u_cir_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (cir_request),
      .advance(grant_take && cir_any),
      .grant  (cir_grant)
  );

  // Look at the PIR tier from the current beam upward. A beam in its turn competes with
  // the test against its deficit, any other with the test after its weight is added. The
  // look stops at the first beam that can send or that is settling, and a settling beam
  // makes the decision wait for it unless its registered candidate can send. A candidate
  // registered early from an interim queue of a DRR walk may not fit, and the beam must
  // not be passed over for it. When no beam stops the look and the current beam's started
  // turn ended in it, the current beam gets a second look with a new turn.
  wire [NUM_BEAMS-1:0] pir_fit = (beam_turn_reg & fit_turn_reg) | (~beam_turn_reg & fit_new_reg);
  wire [NUM_BEAMS-1:0] pir_ready = pir_request & pir_fit;
  wire [NUM_BEAMS-1:0] pir_wait = settling_reg & pir_ok_reg & ~pir_ready;
  wire [NUM_BEAMS-1:0] pir_stop = pir_ready | pir_wait;
  wire [NUM_BEAMS-1:0] pir_upper = pir_stop & pir_from;
  wire pir_wrap = !(|pir_upper);
  wire pir_found = |pir_stop;
  wire [NUM_BEAMS-1:0] pir_current = {{(NUM_BEAMS - 1) {1'b0}}, 1'b1} << pir_beam_reg;
  wire [NUM_BEAMS-1:0] again_first = pir_request & pir_current & beam_turn_reg & fit_new_reg;
  wire pir_restart = !pir_found && (|again_first);

  // Mark the bits at and above the lowest stop in log steps
  wire [NUM_BEAMS-1:0] upper_reach[0:BEAM_W];
  wire [NUM_BEAMS-1:0] stop_reach[0:BEAM_W];

  assign upper_reach[0] = pir_upper;
  assign stop_reach[0]  = pir_stop;

  genvar level;
  generate
    for (level = 0; level < BEAM_W; level = level + 1) begin : g_reach
      assign upper_reach[level+1] = upper_reach[level] | (upper_reach[level] << (1 << level));
      assign stop_reach[level+1]  = stop_reach[level] | (stop_reach[level] << (1 << level));
    end
  endgenerate

  wire [NUM_BEAMS-1:0] pir_reach = pir_wrap ? stop_reach[BEAM_W] : upper_reach[BEAM_W];
  wire [NUM_BEAMS-1:0] pir_first = (pir_wrap ? pir_stop : pir_upper) & ~(pir_reach << 1);
  wire pir_any = pir_found && !(|(pir_first & pir_wait));
  wire [NUM_BEAMS-1:0] beam_grant = cir_any ? cir_grant : pir_any ? pir_first : again_first;
  wire grant_pop = cir_any || pir_any || pir_restart;
  wire grant_pass = !cir_any && !pir_found && (|pir_request);
  reg [BEAM_W-1:0] beam_grant_index;

  // Encode the one-hot grant with OR gates
  always @(*) begin
    beam_grant_index = {BEAM_W{1'b0}};
    for (beam_index = 0; beam_index < NUM_BEAMS; beam_index = beam_index + 1) begin
      beam_grant_index = beam_grant_index |
                         ({BEAM_W{beam_grant[beam_index]}} & beam_index[BEAM_W-1:0]);
    end
  end

  // Find the beams that the PIR search passes over, from the current beam up to the one
  // it stops at. The marks at and above the first stop are the reach of the search.
  wire [NUM_BEAMS-1:0] pir_range = pir_wrap ? pir_from | ~pir_reach : pir_from & ~pir_reach;
  wire [NUM_BEAMS-1:0] grant_skipped = cir_any ? {NUM_BEAMS{1'b0}} :
                                       pir_any ? pir_request & pir_range :
                                                 pir_request & ~again_first;

  // Run a decision over three cycles: grant from the registered vectors, capture the
  // granted beam's state, commit. The grant registers hold until the commit, because no
  // grant is taken while a decision is in flight. The commit checks the eligibility
  // registered in the capture cycle, which covers any engine operation of the grant
  // cycle. An engine operation on the beam in the capture cycle, other than an event at
  // another queue or one that only brings the next length, or a rise of its xoff, cancels
  // the decision, which then starts again.
  reg grant_pop_reg;
  reg grant_pir_reg;
  reg grant_restart_reg;
  reg [NUM_BEAMS-1:0] grant_skipped_reg;
  reg [BEAM_W-1:0] grant_beam_reg;
  reg touch_valid_reg;
  reg [BEAM_W-1:0] touch_beam_reg;

  assign grant_take = init_done && !grant_valid_reg && !slot_valid_reg &&
                      gap_reg == DECISION_GAP[2:0] && (grant_pop || grant_pass) &&
                      pop_in_ready && outstanding_in_ready && !hold;

  // Let an event at another queue of the beam stand beside a decision, an arrival at a
  // higher strict class included. The grant was a strict-priority decision for its cycle,
  // and the class takes the beam at the next decision. Such an event changes only that
  // queue and the beam's list, and a queue joining the list in the capture cycle clears
  // the captured test of a queue alone on it. A miss, or an answer that empties a strict
  // class, still cancels the decision.
  reg aside_last_reg;

  wire aside = event_fire && event_aside_vec[event_beam];
  wire join_here = event_fire && event_join_vec[event_beam] && event_beam == grant_beam_reg;

  always @(posedge clk) begin
    if (!rst_n || dp_rst) begin
      touch_valid_reg <= 1'b0;
      aside_last_reg  <= 1'b0;
    end else begin
      touch_valid_reg <= op_fire && !op_quiet && !aside;
      aside_last_reg  <= aside;
    end
    touch_beam_reg <= op_beam;
  end

  // Find the granted beam that such an event marked in the grant cycle
  wire aside_grant = grant_valid_reg && aside_last_reg && touch_beam_reg == grant_beam_reg;

  assign kept_vec = {{(NUM_BEAMS - 1) {1'b0}}, aside_grant} << grant_beam_reg;

  always @(posedge clk) begin
    if (!rst_n || dp_rst) begin
      grant_valid_reg <= 1'b0;
    end else begin
      grant_valid_reg <= grant_take;
    end
    if (grant_take) begin
      grant_beam_reg    <= beam_grant_index;
      grant_pop_reg     <= grant_pop;
      grant_pir_reg     <= !cir_any;
      grant_restart_reg <= pir_restart;
      grant_skipped_reg <= grant_skipped;
    end
  end

  // Capture the granted beam
  wire [CLASS_W-1:0] grant_class = cur_class_reg[grant_beam_reg*CLASS_W+:CLASS_W];
  wire [QUEUE_W-1:0] grant_queue = {grant_beam_reg, grant_class};
  wire [LEN_W-1:0] grant_head = cur_head_reg[grant_beam_reg*LEN_W+:LEN_W];
  wire [DEFICIT_W-1:0] grant_spendable = spendable_reg[grant_beam_reg*DEFICIT_W+:DEFICIT_W];
  wire [DEFICIT_W-1:0] grant_beam_deficit =
      (beam_turn_reg[grant_beam_reg] && !grant_restart_reg) ?
      beam_deficit_reg[grant_beam_reg*DEFICIT_W+:DEFICIT_W] :
      renewed[grant_beam_reg*DEFICIT_W+:DEFICIT_W];
  wire grant_ok = eligible_reg[grant_beam_reg];

  // Test the head against the beam deficit again. The grant read a fit registered with
  // the weight of the cycle before it, and a bank copy that cuts the weight in between
  // would let the deficit wrap, so such a capture is cancelled and the grant made again.
  wire [DEFICIT_W:0] grant_left = {1'b0, grant_beam_deficit} -
                                  {{(DEFICIT_W + 1 - LEN_W) {1'b0}}, grant_head};
  wire grant_fits = !grant_pir_reg || !grant_left[DEFICIT_W];

  reg [CLASS_W-1:0] slot_class_reg;
  reg [LEN_W-1:0] slot_head_reg;
  reg [LEN_W-1:0] slot_next_reg;
  reg [1:0] slot_count_reg;
  reg [1:0] slot_pending_reg;
  reg [DEFICIT_W-1:0] slot_deficit_reg;
  reg [DEFICIT_W-1:0] slot_beam_deficit_reg;
  reg slot_alone_reg;
  reg [QUANTUM_W-1:0] slot_quantum_reg;
  reg patch_valid_reg;
  reg patch_answer_reg;
  reg [LEN_W-1:0] patch_length_reg;

  // Cancel a decision whose look passed over a beam that gets a new weight before the
  // commit applies the turns, because the look tested the old weight and the commit would
  // add the new one
  reg              weight_last_reg;
  reg [BEAM_W-1:0] weight_last_beam_reg;

  always @(posedge clk) begin
    if (!rst_n || dp_rst) begin
      weight_last_reg <= 1'b0;
    end else begin
      weight_last_reg <= weight_changed;
    end
    weight_last_beam_reg <= weight_beam;
  end

  wire weight_moved = (weight_changed && grant_skipped_reg[weight_beam]) ||
                      (weight_last_reg && grant_skipped_reg[weight_last_beam_reg]);

  // Cancel a decision whose look passed over a beam that an arrival at a higher strict
  // class marked in the cycle before the grant or in the grant cycle, when the arriving
  // packet fits the test that the look made. The look read registers that did not show
  // the arrival yet, and the strict packet is then the beam's candidate.
  reg              mark_last_reg;
  reg              mark_prev_reg;
  reg [BEAM_W-1:0] mark_last_beam_reg;
  reg [BEAM_W-1:0] mark_prev_beam_reg;

  wire [DEFICIT_W-1:0] mark_length = {{(DEFICIT_W - LEN_W) {1'b0}}, quiet_length};
  wire mark_fits = beam_turn_reg[event_beam] ?
                   mark_length <= beam_deficit_reg[event_beam*DEFICIT_W+:DEFICIT_W] :
                   mark_length <= renewed[event_beam*DEFICIT_W+:DEFICIT_W];

  always @(posedge clk) begin
    if (!rst_n || dp_rst) begin
      mark_last_reg <= 1'b0;
      mark_prev_reg <= 1'b0;
    end else begin
      mark_last_reg <= event_fire && event_mark_vec[event_beam] && mark_fits;
      mark_prev_reg <= mark_last_reg;
    end
    mark_last_beam_reg <= event_beam;
    mark_prev_beam_reg <= mark_last_beam_reg;
  end

  wire mark_moved = (mark_last_reg && grant_skipped_reg[mark_last_beam_reg]) ||
                    (mark_prev_reg && grant_skipped_reg[mark_prev_beam_reg]);

  // Patch the capture with a next length that arrives in the capture cycle
  always @(posedge clk) begin
    if (!rst_n || dp_rst) begin
      patch_valid_reg <= 1'b0;
    end else begin
      patch_valid_reg <= grant_valid_reg && op_quiet && event_beam == grant_beam_reg;
    end
    patch_answer_reg <= quiet_answer;
    patch_length_reg <= quiet_length;
  end

  always @(posedge clk) begin
    if (!rst_n || dp_rst) begin
      slot_valid_reg <= 1'b0;
    end else begin
      slot_valid_reg <= grant_valid_reg && ((grant_ok && grant_fits) || !grant_pop_reg) &&
                        !weight_moved && !mark_moved;
    end
    if (grant_valid_reg) begin
      slot_class_reg <= grant_class;
      slot_head_reg <= grant_head;
      slot_next_reg <= cur_next_reg[grant_beam_reg*LEN_W+:LEN_W];
      slot_count_reg <= count_reg[grant_queue*2+:2];
      slot_pending_reg <= pending_reg[grant_queue*2+:2];
      slot_deficit_reg <= grant_spendable - {{(DEFICIT_W - LEN_W) {1'b0}}, grant_head};
      slot_beam_deficit_reg <= grant_left[DEFICIT_W-1:0];
      slot_alone_reg <= list_head_reg[grant_beam_reg*CLASS_W+:CLASS_W] == grant_class &&
                        list_tail_reg[grant_beam_reg*CLASS_W+:CLASS_W] == grant_class &&
                        !join_here;
      slot_quantum_reg <= quantum_reg[grant_beam_reg*QUANTUM_W+:QUANTUM_W];
    end
  end

  // Commit the decision. The remaining deficit is compared with the next length, and a
  // turn that cannot go on or a queue left empty marks the beam.
  wire slot_touched = touch_valid_reg && touch_beam_reg == grant_beam_reg;
  wire slot_pass = slot_valid_reg && !grant_pop_reg;

  assign commit_beam = grant_beam_reg;
  assign commit_queue = {grant_beam_reg, slot_class_reg};
  assign commit_length = slot_head_reg;
  assign commit_next = patch_valid_reg ? patch_length_reg : slot_next_reg;
  assign commit_count = slot_count_reg + {1'b0, patch_valid_reg};
  assign commit_pending = slot_pending_reg - {1'b0, patch_valid_reg && patch_answer_reg};
  // Refuse the queue quarantined in the cycle before, because its blocked bit reaches the
  // registered eligibility only a cycle later
  reg               quarantine_last_reg;
  reg [QUEUE_W-1:0] quarantine_last_queue_reg;

  always @(posedge clk) begin
    if (!rst_n || dp_rst) begin
      quarantine_last_reg <= 1'b0;
    end else begin
      quarantine_last_reg <= quarantine_fire;
    end
    quarantine_last_queue_reg <= quarantine_queue;
  end

  wire slot_quarantined = quarantine_last_reg && quarantine_last_queue_reg == commit_queue;

  assign commit_fire = slot_valid_reg && grant_pop_reg && eligible_reg[grant_beam_reg] &&
                       !xoff_reg[grant_beam_reg] && !slot_touched && !slot_quarantined &&
                       pop_in_ready && outstanding_in_ready;
  assign commit_drr = {1'b0, slot_class_reg} >= FIRST_DRR_CLASS;

  wire commit_turn_end = commit_count == 2'd2 &&
                         {{(DEFICIT_W - LEN_W) {1'b0}}, commit_next} > slot_deficit_reg;
  wire commit_emptied = commit_count == 2'd1 && commit_pending == 2'd0;

  // Start the next turn at once when the queue is alone on its list and the next length
  // fits the new quantum, as the engine's restart would, so that the beam keeps its next
  // decision slot
  wire [DEFICIT_W-1:0] commit_renewed = slot_deficit_reg +
                                        {{(DEFICIT_W - QUANTUM_W) {1'b0}}, slot_quantum_reg};

  assign commit_restart = commit_drr && commit_turn_end && slot_alone_reg &&
                          {{(DEFICIT_W - LEN_W) {1'b0}}, commit_next} <= commit_renewed;
  assign commit_deficit = commit_restart ? commit_renewed : slot_deficit_reg;
  assign commit_mark = (commit_drr && commit_turn_end && !commit_restart) || commit_emptied;

  // Space decisions. A pass that sends nothing takes a slot as well, so that the beams it
  // passed see their new deficits before the next look.
  always @(posedge clk) begin
    if (!rst_n || dp_rst) begin
      gap_reg <= DECISION_GAP[2:0];
    end else if (commit_fire || slot_pass) begin
      gap_reg <= 3'd0;
    end else if (gap_reg != DECISION_GAP[2:0]) begin
      gap_reg <= gap_reg + 3'd1;
    end
  end

  // Update the beam deficits. The beam sent from the PIR tier becomes the current beam
  // and spends its deficit. A beam passed over ends its turn, and one whose turn had not
  // started gains its weight first. So does the current beam when a pass sends nothing,
  // because its failed second look is a turn of its own. A beam with nothing to send
  // drops its deficit.
  wire slot_apply = commit_fire || slot_pass;

  generate
    for (beam = 0; beam < NUM_BEAMS; beam = beam + 1) begin : g_deficit
      wire [BEAM_W-1:0] beam_id = beam;
      wire sent_here = commit_fire && grant_pir_reg && grant_beam_reg == beam_id;
      wire skipped_here = slot_apply && grant_skipped_reg[beam] && !sent_here;
      wire second_look = slot_pass && pir_current[beam];

      always @(posedge clk) begin
        if (!rst_n || dp_rst || !backlogged[beam]) begin
          beam_deficit_reg[beam*DEFICIT_W+:DEFICIT_W] <= {DEFICIT_W{1'b0}};
          beam_turn_reg[beam] <= 1'b0;
        end else if (sent_here) begin
          beam_deficit_reg[beam*DEFICIT_W+:DEFICIT_W] <= slot_beam_deficit_reg;
          beam_turn_reg[beam] <= 1'b1;
        end else if (skipped_here) begin
          if (!beam_turn_reg[beam] || second_look) begin
            beam_deficit_reg[beam*DEFICIT_W+:DEFICIT_W] <= renewed[beam*DEFICIT_W+:DEFICIT_W];
          end
          beam_turn_reg[beam] <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          weight_reg[beam*QUANTUM_W+:QUANTUM_W] <= WEIGHT_RESET;
        end else if (weight_we && weight_beam == beam_id) begin
          weight_reg[beam*QUANTUM_W+:QUANTUM_W] <= weight;
        end
      end
    end
  endgenerate

  // Move the current beam to the beam of every PIR commit
  always @(posedge clk) begin
    if (!rst_n || dp_rst) begin
      pir_beam_reg <= {BEAM_W{1'b0}};
    end else if (commit_fire && grant_pir_reg) begin
      pir_beam_reg <= grant_beam_reg;
    end
  end

  // Tell the shaper in the commit cycle, so that its bits are current again by the next
  // decision for the same queue
  assign dc_valid  = commit_fire;
  assign dc_queue  = commit_queue;
  assign dc_length = commit_length;

  // Register each change of the unfinished bytes with its beam, which keeps the ports and
  // the commit off the adders. The next decision for a beam is 6 cycles away, so the delay
  // never lets a decision see a stale count of its own.
  reg              add_valid_reg;
  reg              miss_valid_reg;
  reg              beat_valid_reg;
  reg              close_valid_reg;
  reg [BEAM_W-1:0] add_beam_reg;
  reg [BEAM_W-1:0] miss_beam_reg;
  reg [BEAM_W-1:0] beat_beam_reg;
  reg [BEAM_W-1:0] close_beam_reg;
  reg [ LEN_W-1:0] add_length_reg;
  reg [ LEN_W-1:0] miss_length_reg;
  reg [       4:0] beat_bytes_reg;
  reg [ LEN_W-1:0] close_unsent_reg;

  always @(posedge clk) begin
    if (!rst_n || dp_rst) begin
      add_valid_reg   <= 1'b0;
      miss_valid_reg  <= 1'b0;
      beat_valid_reg  <= 1'b0;
      close_valid_reg <= 1'b0;
    end else begin
      add_valid_reg   <= commit_fire;
      miss_valid_reg  <= miss_fire;
      beat_valid_reg  <= ob_valid;
      close_valid_reg <= sc_valid;
    end
    add_beam_reg     <= commit_beam;
    miss_beam_reg    <= miss_beam;
    beat_beam_reg    <= ob_beam;
    close_beam_reg   <= sc_beam;
    add_length_reg   <= commit_length;
    miss_length_reg  <= miss_length;
    beat_bytes_reg   <= ob_bytes;
    close_unsent_reg <= sc_length - sc_sent;
  end

  generate
    for (beam = 0; beam < NUM_BEAMS; beam = beam + 1) begin : g_bytes
      wire [BYTES_W-1:0] add = add_valid_reg && add_beam_reg == beam ?
                               {{(BYTES_W - LEN_W) {1'b0}}, add_length_reg} : {BYTES_W{1'b0}};
      wire [BYTES_W-1:0] miss = miss_valid_reg && miss_beam_reg == beam ?
                                {{(BYTES_W - LEN_W) {1'b0}}, miss_length_reg} : {BYTES_W{1'b0}};
      wire [BYTES_W-1:0] beat = beat_valid_reg && beat_beam_reg == beam ?
                                {{(BYTES_W - 5) {1'b0}}, beat_bytes_reg} : {BYTES_W{1'b0}};
      wire [BYTES_W-1:0] unsent = close_valid_reg && close_beam_reg == beam ?
                                  {{(BYTES_W - LEN_W) {1'b0}}, close_unsent_reg} : {BYTES_W{1'b0}};

      always @(posedge clk) begin
        if (!rst_n || dp_rst) begin
          unfinished_reg[beam*BYTES_W+:BYTES_W] <= {BYTES_W{1'b0}};
        end else begin
          unfinished_reg[beam*BYTES_W+:BYTES_W] <= unfinished_reg[beam*BYTES_W+:BYTES_W] + add -
                                                   (miss + beat + unsent);
        end
      end
    end
  endgenerate

endmodule
