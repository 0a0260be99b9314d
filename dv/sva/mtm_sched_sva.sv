// Scheduler checks

module mtm_sched_sva #(
    parameter QUEUE_W = 8,
    parameter BEAM_W  = 5
) (
    input wire                                                 clk,
    input wire                                                 rst_n,
    input wire                                                 dp_rst,
    input wire                                                 init_done,
    input wire                                                 pop_valid,
    input wire                                                 pop_ready,
    input wire [                                  QUEUE_W-1:0] pop_queue,
    input wire                                                 qe_valid,
    input wire                                                 qe_ready,
    input wire [                                  QUEUE_W-1:0] qe_queue,
    input wire [                                          1:0] qe_kind,
    input wire [                                         13:0] qe_length,
    input wire                                                 qe_length_valid,
    input wire                                                 fq_block_valid,
    input wire                                                 fq_block_ready,
    input wire [                                  QUEUE_W-1:0] fq_block_queue,
    input wire                                                 fq_resume_valid,
    input wire                                                 fq_resume_ready,
    input wire [                                  QUEUE_W-1:0] fq_resume_queue,
    input wire                                                 host_req_valid,
    input wire                                                 host_req_ready,
    input wire [                                         15:0] host_req_index,
    input wire [                                          3:0] host_req_op,
    input wire                                                 commit_fire,
    input wire                                                 commit_drr,
    input wire [                                  QUEUE_W-1:0] commit_queue,
    input wire [                                         13:0] commit_length,
    input wire                                                 pop_in_ready,
    input wire                                                 outstanding_in_ready,
    input wire                                                 outstanding_valid,
    input wire                                                 answer,
    input wire                                                 event_fire,
    input wire                                                 load_fire,
    input wire                                                 grant_valid,
    input wire                                                 eval_fire,
    input wire [                                   BEAM_W-1:0] eval_beam,
    input wire [                                         16:0] load_spendable,
    input wire [                                         15:0] load_quantum,
    input wire                                                 load_drr,
    input wire                                                 slot_valid,
    input wire                                                 shadow_busy,
    input wire                                                 access_en,
    input wire                                                 save_valid_reg,
    input wire                                                 ram_en,
    input wire                                                 ram_we,
    input wire [                                  QUEUE_W-1:0] ram_addr,
    input wire [                           QUEUE_W-BEAM_W+76:0] ram_wdata,
    input wire [                           QUEUE_W-BEAM_W+76:0] ram_wmask,
    input wire                                                 extra_valid_reg,
    input wire                                                 copy_write,
    input wire [                                  QUEUE_W-1:0] extra_queue_reg,
    input wire [                               QUEUE_W-BEAM_W-1:0] extra_link_reg,
    input wire [                       2*(1<<QUEUE_W)-1:0] count_reg,
    input wire [                       2*(1<<QUEUE_W)-1:0] pending_reg,
    input wire [                           (1<<QUEUE_W)-1:0] on_list_reg,
    input wire [                            (1<<BEAM_W)-1:0] cur_valid_reg,
    input wire [(1<<BEAM_W)*(QUEUE_W-BEAM_W)-1:0] cur_class_reg,
    input wire [             (1<<BEAM_W)*17-1:0] spendable_reg,
    input wire [             (1<<BEAM_W)*16-1:0] quantum_reg,
    input wire [                            (1<<BEAM_W)-1:0] list_valid_reg,
    input wire [(1<<BEAM_W)*(QUEUE_W-BEAM_W)-1:0] list_head_reg,
    input wire [(1<<BEAM_W)*(QUEUE_W-BEAM_W)-1:0] list_tail_reg,
    input wire [             (1<<BEAM_W)*14-1:0] unfinished_reg,
    input wire [                           (1<<QUEUE_W)-1:0] quarantined_reg,
    input wire [             (1<<BEAM_W)*17-1:0] beam_deficit_reg,
    input wire [             (1<<BEAM_W)*16-1:0] weight_reg,
    input wire [                            (1<<BEAM_W)-1:0] beam_turn_reg,
    input wire [                            (1<<BEAM_W)-1:0] turn_reg,
    input wire                                                 grant_pop_reg,
    input wire                                                 grant_pir_reg,
    input wire [                                   BEAM_W-1:0] grant_beam_reg,
    input wire [                                         16:0] slot_beam_deficit_reg,
    input wire [                            (1<<BEAM_W)-1:0] backlogged,
    input wire                                                 slot_apply,
    input wire                                                 grant_take,
    input wire                                                 cir_any,
    input wire                                                 pir_any,
    input wire                                                 pir_restart,
    input wire [                            (1<<BEAM_W)-1:0] pir_request,
    input wire [                            (1<<BEAM_W)-1:0] pir_wait,
    input wire [                            (1<<BEAM_W)-1:0] pir_first,
    input wire [                            (1<<BEAM_W)-1:0] pir_from_reg,
    input wire [                            (1<<BEAM_W)-1:0] grant_skipped,
    input wire [                            (1<<BEAM_W)-1:0] pir_current,
    input wire [                            (1<<BEAM_W)-1:0] beam_grant,
    input wire                                                 dc_valid,
    input wire [                                  QUEUE_W-1:0] dc_queue,
    input wire [                                         13:0] dc_length
);

  `include "mtm_sva.vh"

  localparam int CLASS_W = QUEUE_W - BEAM_W;
  localparam int NQ = 1 << QUEUE_W;
  localparam int NB = 1 << BEAM_W;
  localparam int NC = 1 << CLASS_W;
  localparam int MAX_PKT = 9216;
  localparam int LINK_LSB = 77;

  reg dp_rst_seen;
  always @(posedge clk) dp_rst_seen <= dp_rst;
  wire in_reset = !rst_n || dp_rst || dp_rst_seen;

  // Hold payloads while a transfer waits
  pop_stable :
  assert property (@(posedge clk) disable iff (reset_window || in_reset)
      pop_valid && !pop_ready |=> pop_valid && $stable(pop_queue));
  qe_stable :
  assert property (@(posedge clk) disable iff (reset_window || in_reset)
      qe_valid && !qe_ready |=> qe_valid && $stable(qe_queue) && $stable(qe_kind) &&
      $stable(qe_length) && $stable(qe_length_valid));
  block_stable :
  assert property (@(posedge clk) disable iff (reset_window || in_reset)
      fq_block_valid && !fq_block_ready |=> fq_block_valid && $stable(fq_block_queue));
  resume_stable :
  assert property (@(posedge clk) disable iff (reset_window || in_reset)
      fq_resume_valid && !fq_resume_ready |=> fq_resume_valid && $stable(fq_resume_queue));
  host_stable :
  assert property (@(posedge clk) disable iff (reset_window || in_reset)
      host_req_valid && !host_req_ready |=> host_req_valid && $stable(host_req_index) &&
      $stable(host_req_op));

  // Pop and outstanding FIFOs
  pop_no_overflow :
  assert property (@(posedge clk) disable iff (reset_window || in_reset)
      commit_fire |-> pop_in_ready);
  outstanding_no_overflow :
  assert property (@(posedge clk) disable iff (reset_window || in_reset)
      commit_fire |-> outstanding_in_ready);
  outstanding_no_underflow :
  assert property (@(posedge clk) disable iff (reset_window || in_reset)
      answer |-> outstanding_valid);

  // Record the queue of every pop in flight, which the answers must follow
  reg [QUEUE_W-1:0] pop_order[16];
  reg [3:0] order_write;
  reg [3:0] order_read;
  always @(posedge clk) begin
    if (in_reset) begin
      order_write <= 4'd0;
      order_read  <= 4'd0;
    end else begin
      if (commit_fire) begin
        pop_order[order_write] <= commit_queue;
        order_write <= order_write + 4'd1;
      end
      if (answer) begin
        order_read <= order_read + 4'd1;
      end
    end
  end

  answer_in_order :
  assert property (@(posedge clk) disable iff (reset_window || in_reset)
      answer |-> pop_order[order_read] == qe_queue);

  // Lists of lengths and pops in flight stay within the queue manager's two entries
  wire [1:0] event_count = count_reg[qe_queue*2+:2];
  wire [1:0] event_pending = pending_reg[qe_queue*2+:2];
  no_answer_without_pop :
  assert property (@(posedge clk) disable iff (reset_window || in_reset)
      answer |-> event_pending != 2'd0);
  no_third_length :
  assert property (@(posedge clk) disable iff (reset_window || in_reset)
      event_fire && qe_length_valid && qe_kind != 2'd2 |-> event_count != 2'd2);
  // The scheduler keeps both counts in one tally that cannot hold a sum above 2, so
  // check the append that would make it, before it is encoded
  no_length_past_pops :
  assert property (@(posedge clk) disable iff (reset_window || in_reset)
      event_fire && qe_length_valid && qe_kind != 2'd2 |->
      {1'b0, event_count} + {1'b0, event_pending} - {2'd0, answer} < 3'd2);

  // Stop the run at the first failure of these checks, because a broken count
  // fails them on every queue in every cycle and the log would fill the disk
  always @(posedge clk) begin
    if (!in_reset) begin
      for (int queue = 0; queue < NQ; queue++) begin
        count_and_pending :
        assert ({1'b0, count_reg[queue*2+:2]} + {1'b0, pending_reg[queue*2+:2]} <= 3'd2)
        else $fatal(1, "queue %0d holds %0d lengths and %0d pops", queue, count_reg[queue*2+:2],
                    pending_reg[queue*2+:2]);
        on_list_drr :
        assert (!on_list_reg[queue] || (queue % NC) >= 2)
        else $fatal(1, "strict queue %0d on an ActiveList", queue);
      end
    end
  end

  // Keep the quantum that each current queue's turn started with. A turn keeps it when a
  // commit cuts the quantum, so the bound takes the larger of the two.
  reg [NB*16-1:0] quantum_last;
  reg [NB*16-1:0] quantum_turn;

  always @(posedge clk) begin
    quantum_last <= quantum_reg;
    for (int beam = 0; beam < NB; beam++) begin
      if (!turn_reg[beam]) begin
        quantum_turn[beam*16+:16] <= quantum_reg[beam*16+:16];
      end
    end
  end

  function automatic [16:0] larger(input [15:0] first, input [15:0] second, input [15:0] third);
    larger = first > second ? (first > third ? first : third) : (second > third ? second : third);
  endfunction

  // Deficits stay in [0, quantum + 9216)
  wire [BEAM_W-1:0] commit_beam = commit_queue[QUEUE_W-1:CLASS_W];
  wire [16:0] commit_quantum = larger(quantum_reg[commit_beam*16+:16],
                                      quantum_last[commit_beam*16+:16],
                                      quantum_turn[commit_beam*16+:16]);
  deficit_covers_pop :
  assert property (@(posedge clk) disable iff (reset_window || in_reset)
      commit_fire && commit_drr |-> {3'd0, commit_length} <= spendable_reg[commit_beam*17+:17]);
  deficit_bounded_at_pop :
  assert property (@(posedge clk) disable iff (reset_window || in_reset)
      commit_fire && commit_drr |->
      {1'b0, spendable_reg[commit_beam*17+:17]} < {1'b0, commit_quantum} + MAX_PKT);
  deficit_bounded_at_load :
  assert property (@(posedge clk) disable iff (reset_window || in_reset)
      load_fire && load_drr |-> {1'b0, load_spendable} < {2'd0, load_quantum} + MAX_PKT);

  // The engine leaves the queued RAM writes alone, takes only an event at another beam in
  // a commit cycle and none there while the banks are copied, and decisions stay 6 cycles
  // apart
  engine_idle_at_decision :
  assert property (@(posedge clk) disable iff (reset_window || in_reset)
      save_valid_reg || extra_valid_reg || copy_write |-> !access_en && !event_fire);
  event_beside_decision :
  assert property (@(posedge clk) disable iff (reset_window || in_reset)
      slot_valid && (access_en || event_fire) |->
      event_fire && !shadow_busy && qe_queue[QUEUE_W-1:QUEUE_W-BEAM_W] != grant_beam_reg);
  // A decision commits only if the engine left its beam alone in the capture cycle
  no_eval_before_commit :
  assert property (@(posedge clk) disable iff (reset_window || in_reset)
      grant_valid && eval_fire && eval_beam == grant_beam_reg |=> !commit_fire);
  decisions_spaced :
  assert property (@(posedge clk) disable iff (reset_window || in_reset)
      commit_fire |=> !commit_fire [* 5]);

  // Beam byte counts never go below zero
  always @(posedge clk) begin
    if (!in_reset) begin
      for (int beam = 0; beam < NB; beam++) begin
        unfinished_bounded :
        assert (unfinished_reg[beam*14+:14] <= MAX_PKT)
        else $error("beam %0d unfinished bytes %0d", beam, unfinished_reg[beam*14+:14]);
      end
    end
  end

  // Keep the weight that each beam's turn started with, and the weight of the cycle
  // before, because a capture adds the weight it reads a cycle ahead of the commit
  reg [NB*17-1:0] beam_deficit_last;
  reg [NB*16-1:0] weight_last;
  reg [NB*16-1:0] weight_turn;

  always @(posedge clk) begin
    beam_deficit_last <= beam_deficit_reg;
    weight_last <= weight_reg;
    for (int beam = 0; beam < NB; beam++) begin
      if (!beam_turn_reg[beam]) begin
        weight_turn[beam*16+:16] <= weight_last[beam*16+:16];
      end
    end
  end

  function automatic [17:0] beam_bound(input int beam);
    beam_bound = larger(weight_reg[beam*16+:16], weight_last[beam*16+:16],
                        weight_turn[beam*16+:16]) + MAX_PKT;
  endfunction

  // A beam deficit only grows at the start of a turn or when a turn ends unused, and then
  // stays below the weight of the turn plus 9,216
  always @(posedge clk) begin
    if (!in_reset && rst_n && !dp_rst_seen) begin
      for (int beam = 0; beam < NB; beam++) begin
        beam_deficit_bounded :
        assert (beam_deficit_reg[beam*17+:17] <= beam_deficit_last[beam*17+:17] ||
                {1'b0, beam_deficit_reg[beam*17+:17]} < beam_bound(beam))
        else $error("beam %0d deficit grew to %0d with weight %0d", beam,
                    beam_deficit_reg[beam*17+:17], weight_last[beam*16+:16]);
      end
    end
  end

  // Check the beam deficit that a capture computes, before the commit writes it, and the
  // one the commit leaves
  beam_deficit_bounded_at_capture :
  assert property (@(posedge clk) disable iff (reset_window || in_reset)
      slot_valid && grant_pop_reg && grant_pir_reg |->
      {1'b0, slot_beam_deficit_reg} < beam_bound(grant_beam_reg));
  beam_deficit_bounded_at_commit :
  assert property (@(posedge clk) disable iff (reset_window || in_reset)
      commit_fire && grant_pir_reg |=>
      {1'b0, beam_deficit_reg[$past(grant_beam_reg)*17+:17]} < beam_bound($past(grant_beam_reg)));

  // A beam deficit and turn flag change only in a decision slot, or when the beam leaves
  // the beam ActiveList and both are cleared
  genvar beam_index;
  generate
    for (beam_index = 0; beam_index < NB; beam_index++) begin : g_beam_rule
      beam_state_at_decisions :
      assert property (@(posedge clk) disable iff (reset_window || in_reset)
          !slot_apply && backlogged[beam_index] |=>
          $stable(beam_deficit_reg[beam_index*17+:17]) && $stable(beam_turn_reg[beam_index]));
      beam_left_cleared :
      assert property (@(posedge clk) disable iff (reset_window || in_reset)
          !backlogged[beam_index] |=> beam_deficit_reg[beam_index*17+:17] == 0 &&
          !beam_turn_reg[beam_index]);
    end
  endgenerate

  // A PIR search passes over only beams of the tier, never a beam it must wait for, and
  // gives the second look only to the current beam with a started turn
  wire [NB-1:0] first_below = pir_first - 1'b1;
  wire [NB-1:0] first_range = (pir_first & pir_from_reg) != 0 ? pir_from_reg & first_below :
                                                                pir_from_reg | first_below;
  pir_passes_tier_only :
  assert property (@(posedge clk) disable iff (reset_window || in_reset)
      grant_take |-> (grant_skipped & ~pir_request) == 0);
  pir_passes_range :
  assert property (@(posedge clk) disable iff (reset_window || in_reset)
      grant_take && !cir_any && pir_any |-> grant_skipped == (pir_request & first_range));
  pir_never_passes_waiting :
  assert property (@(posedge clk) disable iff (reset_window || in_reset)
      grant_take && !cir_any && pir_any |-> (first_range & pir_wait) == 0);
  pir_second_look_current :
  assert property (@(posedge clk) disable iff (reset_window || in_reset)
      grant_take && !cir_any && pir_restart |->
      beam_grant == pir_current && (beam_grant & beam_turn_reg) != 0);

  // A quarantined queue is never chosen, and the shaper sees every decision once
  quarantined_never_chosen :
  assert property (@(posedge clk) disable iff (reset_window || in_reset)
      commit_fire |-> !quarantined_reg[commit_queue]);
  decision_reported :
  assert property (@(posedge clk) disable iff (reset_window || in_reset)
      dc_valid == commit_fire && (!dc_valid || (dc_queue == commit_queue &&
      dc_length == commit_length)));

  // Follow the links the engine writes and walk every ActiveList: each queue marked on
  // the list is reached exactly once from the head, and the walk ends at the tail. A
  // link written in the cycle after the list registers moved is taken from the engine.
  reg [CLASS_W-1:0] link_shadow[NQ];
  always @(posedge clk) begin
    if (ram_en && ram_we && ram_wmask[LINK_LSB]) begin
      link_shadow[ram_addr] <= ram_wdata[LINK_LSB+:CLASS_W];
    end
  end

  always @(posedge clk) begin
    if (!in_reset && init_done) begin
      for (int beam = 0; beam < NB; beam++) begin
        int marked;
        int walked;
        int class_index;
        bit [NC-1:0] seen;
        marked = 0;
        for (int cls = 0; cls < NC; cls++) marked += on_list_reg[beam*NC+cls];
        walked = 0;
        seen = '0;
        if (list_valid_reg[beam]) begin
          class_index = list_head_reg[beam*CLASS_W+:CLASS_W];
          for (int step = 0; step < NC; step++) begin
            if (seen[class_index] || !on_list_reg[beam*NC+class_index]) break;
            seen[class_index] = 1'b1;
            walked++;
            if (class_index == list_tail_reg[beam*CLASS_W+:CLASS_W]) break;
            if (extra_valid_reg && extra_queue_reg == beam * NC + class_index) begin
              class_index = extra_link_reg;
            end else begin
              class_index = link_shadow[beam*NC+class_index];
            end
          end
        end
        list_intact :
        assert (walked == marked)
        else $error("beam %0d ActiveList reaches %0d of %0d queues", beam, walked, marked);
        current_is_head :
        assert (!cur_valid_reg[beam] || cur_class_reg[beam*CLASS_W+:CLASS_W] < 2 ||
                (list_valid_reg[beam] &&
                 cur_class_reg[beam*CLASS_W+:CLASS_W] == list_head_reg[beam*CLASS_W+:CLASS_W]))
        else $error("beam %0d current DRR queue is not the list head", beam);
      end
    end
  end

endmodule

bind mtm_sched mtm_sched_sva #(
    .QUEUE_W(QUEUE_W),
    .BEAM_W (BEAM_W)
) u_sched_sva (
    .*,
    .ram_en         (u_store.ram_en),
    .ram_we         (u_store.ram_we),
    .ram_addr       (u_store.ram_addr),
    .ram_wdata      (u_store.ram_wdata),
    .ram_wmask      (u_store.ram_wmask),
    .save_valid_reg (u_store.save_valid_reg),
    .extra_valid_reg(u_store.extra_valid_reg),
    .extra_queue_reg(u_store.extra_queue_reg),
    .extra_link_reg (u_store.extra_link_reg),
    .copy_write     (u_store.copy_write),
    .unfinished_reg (u_beam.unfinished_reg),
    .weight_reg     (u_beam.weight_reg),
    .beam_turn_reg  (u_beam.beam_turn_reg),
    .grant_pop_reg  (u_beam.grant_pop_reg),
    .grant_pir_reg  (u_beam.grant_pir_reg),
    .grant_beam_reg (u_beam.grant_beam_reg),
    .slot_beam_deficit_reg(u_beam.slot_beam_deficit_reg),
    .backlogged     (u_beam.backlogged),
    .slot_apply     (u_beam.slot_apply),
    .grant_take     (u_beam.grant_take),
    .cir_any        (u_beam.cir_any),
    .pir_any        (u_beam.pir_any),
    .pir_restart    (u_beam.pir_restart),
    .pir_request    (u_beam.pir_request),
    .pir_wait       (u_beam.pir_wait),
    .pir_first      (u_beam.pir_first),
    .pir_from_reg   (u_beam.pir_from),
    .grant_skipped  (u_beam.grant_skipped),
    .pir_current    (u_beam.pir_current),
    .beam_grant     (u_beam.beam_grant)
);
