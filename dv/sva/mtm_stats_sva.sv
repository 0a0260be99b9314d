// Statistics checker

module mtm_stats_sva (
    input wire clk,
    input wire rst_n,

    input wire       intake_ev_valid,
    input wire [2:0] intake_ev_kind,
    input wire [2:0] intake_ev_reason,
    input wire [1:0] intake_ev_color,
    input wire       admit_ev_valid,
    input wire [2:0] admit_ev_kind,
    input wire [2:0] admit_ev_reason,
    input wire [1:0] admit_ev_color,
    input wire       enq_ev_valid,
    input wire [2:0] enq_ev_kind,
    input wire [2:0] enq_ev_reason,
    input wire [1:0] enq_ev_color,
    input wire       qman_ev_valid,
    input wire [2:0] qman_ev_kind,

    input wire       deq_ev_valid,
    input wire [2:0] deq_ev_kind,
    input wire [2:0] deq_ev_reason,
    input wire [1:0] deq_ev_color,

    input wire       host_req_valid,
    input wire       host_req_ready,
    input wire       host_rsp_valid,
    input wire       init_done_reg,
    input wire [4:0] fifo_full_n,
    input wire       issue,
    input wire       phase_reg,
    input wire       hold,
    input wire       queue_busy,
    input wire       beam_busy,
    input wire       queue_acc_big,
    input wire       queue_acc_small,
    input wire       beam_acc_big,
    input wire       beam_acc_small,
    input wire       steal,
    input wire [2:0] job_state_reg
);

  `include "mtm_sva.vh"

  localparam [2:0] EV_ENQ = 3'd0;
  localparam [2:0] EV_SENT = 3'd1;
  localparam [2:0] EV_DROP = 3'd2;
  localparam [2:0] EV_ENQ_MARKED = 3'd3;
  localparam [2:0] DROP_POLICED = 3'd0;
  localparam [2:0] DROP_AGE = 3'd4;
  localparam [2:0] DROP_ERROR = 3'd5;
  localparam [2:0] DROP_FLUSH = 3'd6;
  localparam [2:0] JOB_IDLE = 3'd0;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (reset_window);

  // No event is lost: every FIFO takes its event
  intake_fifo_room :
  assert property (intake_ev_valid |-> fifo_full_n[0]);

  admit_fifo_room :
  assert property (admit_ev_valid |-> fifo_full_n[1]);

  enq_fifo_room :
  assert property (enq_ev_valid |-> fifo_full_n[2]);

  qman_fifo_room :
  assert property (qman_ev_valid |-> fifo_full_n[3]);

  deq_fifo_room :
  assert property (deq_ev_valid |-> fifo_full_n[4]);

  // Events come only after the counters are cleared
  events_after_init :
  assert property (!init_done_reg |->
      !(intake_ev_valid || admit_ev_valid || enq_ev_valid || qman_ev_valid || deq_ev_valid));

  // Each source sends only its own kinds, with a real color
  intake_kinds :
  assert property (intake_ev_valid |->
      intake_ev_kind == EV_DROP && intake_ev_reason == DROP_POLICED && intake_ev_color != 2'd3);

  admit_kinds :
  assert property (admit_ev_valid |->
      admit_ev_kind == EV_DROP && admit_ev_reason != DROP_POLICED &&
      admit_ev_reason != DROP_AGE && admit_ev_reason <= DROP_FLUSH && admit_ev_color != 2'd3);

  enq_kinds :
  assert property (enq_ev_valid |-> enq_ev_kind == EV_DROP &&
      (enq_ev_reason == DROP_ERROR || enq_ev_reason == DROP_FLUSH) && enq_ev_color != 2'd3);

  qman_kinds :
  assert property (qman_ev_valid |-> qman_ev_kind == EV_ENQ || qman_ev_kind == EV_ENQ_MARKED);

  deq_kinds :
  assert property (deq_ev_valid |-> deq_ev_kind == EV_SENT || (deq_ev_kind == EV_DROP &&
      (deq_ev_reason == DROP_AGE || deq_ev_reason == DROP_ERROR) && deq_ev_color != 2'd3));

  // Reads in even cycles and writes in odd ones never meet on a RAM port
  issue_even :
  assert property (issue |-> !phase_reg && !hold && !steal);

  direct_access_idle :
  assert property ((queue_acc_big || queue_acc_small || beam_acc_big || beam_acc_small) &&
      init_done_reg && !steal |-> !queue_busy && !beam_busy && !issue);

  steal_free_slot :
  assert property (steal |-> !phase_reg && !issue);

  // A snapshot stops events for at most 24 cycles
  snapshot_stall_bound :
  assert property ($rose(hold) |-> ##[1:24] !hold);

  // One response per request
  response_when_busy :
  assert property (host_rsp_valid |-> job_state_reg == JOB_IDLE);

  ready_when_idle :
  assert property (host_req_ready |-> job_state_reg == JOB_IDLE);

endmodule

bind mtm_stats mtm_stats_sva u_mtm_stats_sva (.*);
