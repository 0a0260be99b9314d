// Queue manager checks

`include "mtm_defs.vh"

module mtm_qman_sva #(
    parameter QUEUE_W = 8,
    parameter REC_W   = 14
) (
    input wire               clk,
    input wire               rst_n,
    input wire               dp_rst,
    input wire               eq_valid,
    input wire               eq_ready,
    input wire [QUEUE_W-1:0] eq_queue,
    input wire [  REC_W-1:0] eq_record,
    input wire [       13:0] eq_length,
    input wire               pop_valid,
    input wire               pop_ready,
    input wire [QUEUE_W-1:0] pop_queue,
    input wire               pc_valid,
    input wire               pc_ready,
    input wire [QUEUE_W-1:0] pc_queue,
    input wire [  REC_W-1:0] pc_record,
    input wire [       13:0] pc_length,
    input wire               qe_valid,
    input wire               qe_ready,
    input wire [QUEUE_W-1:0] qe_queue,
    input wire [        1:0] qe_kind,
    input wire [       13:0] qe_length,
    input wire               qe_length_valid,
    input wire               fq_block_valid,
    input wire               fq_block_ready,
    input wire [QUEUE_W-1:0] fq_block_queue,
    input wire               fq_resume_valid,
    input wire               fq_resume_ready,
    input wire [QUEUE_W-1:0] fq_resume_queue,
    input wire               qd_valid,
    input wire               qd_ready,
    input wire [  REC_W-1:0] qd_record,
    input wire [QUEUE_W-1:0] qd_queue,
    input wire               host_req_valid,
    input wire               host_req_ready,
    input wire [       15:0] host_req_index,
    input wire [        3:0] host_req_op,
    input wire               host_rsp_valid,
    input wire [        3:0] host_rsp_code,
    input wire               issue,
    input wire               issue_remove,
    input wire               phase_reg,
    input wire               removing,
    input wire               hold,
    input wire               pc_push,
    input wire               qe_push,
    input wire               qd_push,
    input wire               return_push,
    input wire [        2:0] pc_fill,
    input wire [        2:0] qe_fill,
    input wire [        2:0] qd_fill,
    input wire [        2:0] return_fill,
    input wire [        3:0] request,
    input wire               issue_enq,
    input wire               issue_pop,
    input wire               issue_host,
    input wire               issue_quarantine,
    input wire               host_flag,
    input wire               qf_room,
    input wire               qf_valid,
    input wire               qf_quarantine,
    input wire               qf_raised,
    input wire               dp_stop
);

  `include "mtm_sva.vh"

  localparam int DEPTH = 4;
  localparam int EVENT_DEPTH = 6;

  reg dp_rst_seen;
  always @(posedge clk) dp_rst_seen <= dp_rst;
  wire in_reset = !rst_n || dp_rst || dp_rst_seen;

  // Hold payloads while a transfer waits
  eq_stable :
  assert property (@(posedge clk) disable iff (reset_window || in_reset)
      eq_valid && !eq_ready |=> eq_valid && $stable(eq_queue) && $stable(eq_record) &&
      $stable(eq_length));
  pop_stable :
  assert property (@(posedge clk) disable iff (reset_window || in_reset)
      pop_valid && !pop_ready |=> pop_valid && $stable(pop_queue));
  pc_stable :
  assert property (@(posedge clk) disable iff (reset_window || in_reset)
      pc_valid && !pc_ready |=> pc_valid && $stable(pc_queue) && $stable(pc_record) &&
      $stable(pc_length));
  qe_stable :
  assert property (@(posedge clk) disable iff (reset_window || in_reset)
      qe_valid && !qe_ready |=> qe_valid && $stable(qe_queue) && $stable(qe_kind) &&
      $stable(qe_length) && $stable(qe_length_valid));
  qd_stable :
  assert property (@(posedge clk) disable iff (reset_window || in_reset)
      qd_valid && !qd_ready |=> qd_valid && $stable(qd_queue) && $stable(qd_record));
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

  // Output FIFOs never overflow
  pc_no_overflow :
  assert property (@(posedge clk) disable iff (reset_window || in_reset)
      pc_push |-> pc_fill < DEPTH);
  qe_no_overflow :
  assert property (@(posedge clk) disable iff (reset_window || in_reset)
      qe_push |-> qe_fill < EVENT_DEPTH);
  qd_no_overflow :
  assert property (@(posedge clk) disable iff (reset_window || in_reset)
      qd_push |-> qd_fill < DEPTH);
  return_no_overflow :
  assert property (@(posedge clk) disable iff (reset_window || in_reset)
      return_push |-> return_fill < DEPTH);

  // Commands issue on even cycles, so that state writes fall between reads
  issue_on_slot :
  assert property (@(posedge clk) disable iff (reset_window || in_reset)
      issue |-> !phase_reg && !hold);
  remove_only_flushing :
  assert property (@(posedge clk) disable iff (reset_window || in_reset)
      issue_remove |-> removing);
  remove_paused_at_stop :
  assert property (@(posedge clk) disable iff (reset_window || in_reset)
      issue_remove |-> !dp_stop);

  // Track the last of enq, host and removal to win the slot. The turn starts at enq after
  // a reset, as if removal had won last.
  wire [2:0] turn_request = {request[3], request[2], request[0]};
  wire [2:0] turn_issue = {issue_remove, issue_host, issue_enq};
  reg  [2:0] turn_last;

  always @(posedge clk) begin
    if (in_reset) begin
      turn_last <= 3'b100;
    end else if (|turn_issue) begin
      turn_last <= turn_issue;
    end
  end

  // Pick the first request above the last winner, wrapping around
  reg [2:0] turn_expected;
  always @(*) begin
    case (turn_last)
      3'b001:  turn_expected = turn_request[1] ? 3'b010 : turn_request[2] ? 3'b100 : turn_request;
      3'b010:  turn_expected = turn_request[2] ? 3'b100 : turn_request[0] ? 3'b001 : turn_request;
      default: turn_expected = turn_request[0] ? 3'b001 : turn_request[1] ? 3'b010 : turn_request;
    endcase
  end

  // Enq, host and removal take turns round robin behind any pop, which leaves the turn
  // where it was
  turn_round_robin :
  assert property (@(posedge clk) disable iff (reset_window || in_reset)
      |turn_issue |-> !request[1] && turn_issue == turn_expected);

  // A command that can change a queue flag issues only while admit has room for the change
  flag_change_with_room :
  assert property (@(posedge clk) disable iff (reset_window || in_reset)
      issue_pop || issue_remove || issue_quarantine || (issue_host && host_flag) |-> qf_room);

  // A newly raised quarantine is a flag change that sets the quarantine flag
  raised_is_quarantine :
  assert property (@(posedge clk) disable iff (reset_window || in_reset)
      qf_raised |-> qf_valid && qf_quarantine);

  // A resume leaves only after every earlier event
  resume_after_events :
  assert property (@(posedge clk) disable iff (reset_window || in_reset)
      fq_resume_valid |-> hold && !qe_valid);

  // Every host request gets one response
  int unsigned host_open;
  always @(posedge clk) begin
    if (!rst_n) begin
      host_open <= 0;
    end else begin
      host_open <= host_open + (host_req_valid && host_req_ready) - host_rsp_valid;
    end
  end
  host_one_open :
  assert property (@(posedge clk) disable iff (reset_window) host_open <= 1);
  host_no_extra_response :
  assert property (@(posedge clk) disable iff (reset_window)
      host_rsp_valid |-> host_open == 1 || (host_req_valid && host_req_ready));

  // A datapath reset answers the open request with BUSY and takes none in its cycle
  host_none_taken_at_reset :
  assert property (@(posedge clk) disable iff (reset_window) dp_rst |-> !host_req_ready);
  host_busy_at_reset :
  assert property (@(posedge clk) disable iff (reset_window)
      dp_rst && host_open == 1 && !host_rsp_valid |=>
      host_rsp_valid && host_rsp_code == `MTM_RC_BUSY);

endmodule

module mtm_qman_engine_sva #(
    parameter QUEUE_W = 8,
    parameter REC_W   = 14,
    parameter ENT_W   = 14
) (
    input wire                        clk,
    input wire                        rst_n,
    input wire                        issue,
    input wire                        write5_reg,
    input wire                        v2_reg,
    input wire                        v3_reg,
    input wire                        v4_reg,
    input wire                        st5_valid_reg,
    input wire [         QUEUE_W-1:0] q2_reg,
    input wire [         QUEUE_W-1:0] q4_reg,
    input wire [         QUEUE_W-1:0] q5_reg,
    input wire                        forward4_reg,
    input wire                        forward5_reg,
    input wire [                 2:0] cmd2_reg,
    input wire                        flushing,
    input wire                        quarantined,
    input wire                        s2_write,
    input wire                        s2_read,
    input wire                        s2_qe,
    input wire [                 1:0] s2_qe_kind,
    input wire                        s2_qe_length_valid,
    input wire [             ENT_W:0] packets,
    input wire [          ENT_W+13:0] bytes,
    input wire                        change3_reg,
    input wire                        change_down3_reg,
    input wire [                13:0] change_operand3_reg,
    input wire [5*ENT_W+2*REC_W+44:0] st3_reg,
    input wire [5*ENT_W+2*REC_W+44:0] s4_final
);

  `include "mtm_sva.vh"

  localparam int ENTRIES = 1 << ENT_W;
  localparam [2:0] CMD_ENQ = 3'd0;
  localparam [2:0] CMD_POP = 3'd1;
  localparam [2:0] CMD_REMOVE = 3'd2;
  localparam [1:0] QEV_APPEND = 2'd0;

  state_port_free :
  assert property (@(posedge clk) disable iff (reset_window) !(issue && write5_reg));

  // The stage 1 compares pick the same state as compares made in stage 2
  forward_newest :
  assert property (@(posedge clk) disable iff (reset_window)
      v2_reg |-> forward4_reg == (v4_reg && q4_reg == q2_reg));
  forward_written :
  assert property (@(posedge clk) disable iff (reset_window)
      v2_reg && !forward4_reg |-> forward5_reg == (st5_valid_reg && q5_reg == q2_reg));

  // Stages 3 and 4 together add or subtract one copy
  localparam int QS_PACKETS = 3 * ENT_W + 2 * REC_W + 28;
  localparam int QS_BYTES = QS_PACKETS + ENT_W + 1;
  wire [ENT_W:0] packets3 = st3_reg[QS_PACKETS+:ENT_W+1];
  wire [ENT_W+13:0] bytes3 = st3_reg[QS_BYTES+:ENT_W+14];
  wire [ENT_W+13:0] length3 = {
    {ENT_W{1'b0}}, change_down3_reg ? ~change_operand3_reg : change_operand3_reg
  };
  wire [ENT_W:0] packets_expected = !change3_reg ? packets3 :
      change_down3_reg ? packets3 - 1'b1 : packets3 + 1'b1;
  wire [ENT_W+13:0] bytes_expected = !change3_reg ? bytes3 :
      change_down3_reg ? bytes3 - length3 : bytes3 + length3;
  count_update :
  assert property (@(posedge clk) disable iff (reset_window)
      v3_reg |=> s4_final[QS_PACKETS+:ENT_W+1] == $past(packets_expected) &&
      s4_final[QS_BYTES+:ENT_W+14] == $past(bytes_expected));

  // Queue state stays consistent
  packets_bounded :
  assert property (@(posedge clk) disable iff (reset_window) v2_reg |-> packets <= ENTRIES);
  empty_has_no_bytes :
  assert property (@(posedge clk) disable iff (reset_window)
      v2_reg && packets == 0 |-> bytes == 0);
  bytes_bounded :
  assert property (@(posedge clk) disable iff (reset_window)
      v2_reg |-> bytes <= packets * 9216);

  // A flushed or quarantined queue takes no arrival
  no_link_when_flagged :
  assert property (@(posedge clk) disable iff (reset_window)
      v2_reg && cmd2_reg == CMD_ENQ && (flushing || quarantined) |-> !s2_write);

  // Nothing is popped or removed from a quarantined queue
  quarantined_kept :
  assert property (@(posedge clk) disable iff (reset_window)
      v2_reg && (cmd2_reg == CMD_POP || cmd2_reg == CMD_REMOVE) && quarantined |-> !s2_write);

  // Events follow the two-entry rule
  append_rule :
  assert property (@(posedge clk) disable iff (reset_window)
      v2_reg && s2_qe && s2_qe_kind == QEV_APPEND |-> cmd2_reg == CMD_ENQ && packets <= 1);
  third_rule :
  assert property (@(posedge clk) disable iff (reset_window)
      v2_reg && cmd2_reg == CMD_POP && s2_qe_length_valid |-> s2_read && packets >= 3);

endmodule

module mtm_qman_entries_sva (
    input wire clk,
    input wire rst_n,
    input wire stage_access,
    input wire stage_en,
    input wire list_grant
);

  `include "mtm_sva.vh"

  // The free list uses the entry RAM only in cycles without a stage 2 command
  entry_port_free :
  assert property (@(posedge clk) disable iff (reset_window) !(stage_access && list_grant));
  stage_owns_port :
  assert property (@(posedge clk) disable iff (reset_window) stage_en |-> stage_access);

endmodule

bind mtm_qman mtm_qman_sva #(
    .QUEUE_W(QUEUE_W),
    .REC_W  (REC_W)
) u_qman_sva (
    .*
);

bind mtm_qman_engine mtm_qman_engine_sva #(
    .QUEUE_W(QUEUE_W),
    .REC_W  (REC_W),
    .ENT_W  (ENT_W)
) u_engine_sva (
    .*
);

bind mtm_qman_entries mtm_qman_entries_sva u_entries_sva (.*);
