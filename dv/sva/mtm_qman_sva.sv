// Queue manager checks

module mtm_qman_sva #(
    parameter QUEUE_W = 8,
    parameter REC_W   = 14,
    parameter ENT_W   = 14
) (
    input wire               clk,
    input wire               rst_n,
    input wire               dp_rst,
    input wire               init_done,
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
    input wire               issue,
    input wire               issue_remove,
    input wire               phase_reg,
    input wire               removing_reg,
    input wire               hold_reg,
    input wire               write5_reg,
    input wire               s2_entry_en,
    input wire               list_grant,
    input wire               v2_reg,
    input wire [        2:0] cmd2_reg,
    input wire               flushing,
    input wire               quarantined,
    input wire               s2_write,
    input wire               s2_read,
    input wire               s2_qe,
    input wire [        1:0] s2_qe_kind,
    input wire               s2_qe_length_valid,
    input wire [  ENT_W:0]   packets,
    input wire [ENT_W+13:0]  bytes,
    input wire               push_pc,
    input wire               push_qe,
    input wire               push_qd,
    input wire               push_return,
    input wire [        2:0] pc_fill,
    input wire [        2:0] qe_fill,
    input wire [        2:0] qd_fill,
    input wire [        2:0] return_fill
);

  localparam int ENTRIES = 1 << ENT_W;
  localparam int DEPTH = 4;
  localparam [2:0] CMD_ENQ = 3'd0;
  localparam [2:0] CMD_POP = 3'd1;
  localparam [1:0] QEV_APPEND = 2'd0;

  reg dp_rst_seen;
  always @(posedge clk) dp_rst_seen <= dp_rst;
  wire in_reset = !rst_n || dp_rst || dp_rst_seen;

  // Hold payloads while a transfer waits
  eq_stable :
  assert property (@(posedge clk) disable iff (in_reset)
      eq_valid && !eq_ready |=> eq_valid && $stable(eq_queue) && $stable(eq_record) &&
      $stable(eq_length));
  pop_stable :
  assert property (@(posedge clk) disable iff (in_reset)
      pop_valid && !pop_ready |=> pop_valid && $stable(pop_queue));
  pc_stable :
  assert property (@(posedge clk) disable iff (in_reset)
      pc_valid && !pc_ready |=> pc_valid && $stable(pc_queue) && $stable(pc_record) &&
      $stable(pc_length));
  qe_stable :
  assert property (@(posedge clk) disable iff (in_reset)
      qe_valid && !qe_ready |=> qe_valid && $stable(qe_queue) && $stable(qe_kind) &&
      $stable(qe_length) && $stable(qe_length_valid));
  qd_stable :
  assert property (@(posedge clk) disable iff (in_reset)
      qd_valid && !qd_ready |=> qd_valid && $stable(qd_queue) && $stable(qd_record));
  block_stable :
  assert property (@(posedge clk) disable iff (in_reset)
      fq_block_valid && !fq_block_ready |=> fq_block_valid && $stable(fq_block_queue));
  resume_stable :
  assert property (@(posedge clk) disable iff (in_reset)
      fq_resume_valid && !fq_resume_ready |=> fq_resume_valid && $stable(fq_resume_queue));
  host_stable :
  assert property (@(posedge clk) disable iff (in_reset)
      host_req_valid && !host_req_ready |=> host_req_valid && $stable(host_req_index) &&
      $stable(host_req_op));

  // Output FIFOs never overflow
  pc_no_overflow :
  assert property (@(posedge clk) disable iff (in_reset) push_pc |-> pc_fill < DEPTH);
  qe_no_overflow :
  assert property (@(posedge clk) disable iff (in_reset) push_qe |-> qe_fill < DEPTH);
  qd_no_overflow :
  assert property (@(posedge clk) disable iff (in_reset) push_qd |-> qd_fill < DEPTH);
  return_no_overflow :
  assert property (@(posedge clk) disable iff (in_reset) push_return |-> return_fill < DEPTH);

  // Commands issue on even cycles, so that state writes fall between reads
  issue_on_slot :
  assert property (@(posedge clk) disable iff (in_reset) issue |-> !phase_reg && !hold_reg);
  state_port_free :
  assert property (@(posedge clk) disable iff (in_reset) !(issue && write5_reg));
  entry_port_free :
  assert property (@(posedge clk) disable iff (in_reset) !(s2_entry_en && list_grant));
  remove_only_flushing :
  assert property (@(posedge clk) disable iff (in_reset) issue_remove |-> removing_reg);

  // Queue state stays consistent
  packets_bounded :
  assert property (@(posedge clk) disable iff (in_reset) v2_reg |-> packets <= ENTRIES);
  empty_has_no_bytes :
  assert property (@(posedge clk) disable iff (in_reset)
      v2_reg && packets == 0 |-> bytes == 0);
  bytes_bounded :
  assert property (@(posedge clk) disable iff (in_reset)
      v2_reg |-> bytes <= packets * 9216);

  // A flushed or quarantined queue takes no arrival
  no_link_when_flagged :
  assert property (@(posedge clk) disable iff (in_reset)
      v2_reg && cmd2_reg == CMD_ENQ && (flushing || quarantined) |-> !s2_write);

  // Events follow the two-entry rule
  append_rule :
  assert property (@(posedge clk) disable iff (in_reset)
      v2_reg && s2_qe && s2_qe_kind == QEV_APPEND |-> cmd2_reg == CMD_ENQ && packets <= 1);
  third_rule :
  assert property (@(posedge clk) disable iff (in_reset)
      v2_reg && cmd2_reg == CMD_POP && s2_qe_length_valid |-> s2_read && packets >= 3);

  // A resume leaves only after every earlier event
  resume_after_events :
  assert property (@(posedge clk) disable iff (in_reset)
      fq_resume_valid |-> hold_reg && !qe_valid);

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
  assert property (@(posedge clk) disable iff (!rst_n) host_open <= 1);
  host_no_extra_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_rsp_valid |-> host_open == 1 || (host_req_valid && host_req_ready));

endmodule

bind mtm_qman mtm_qman_sva #(
    .QUEUE_W(QUEUE_W),
    .REC_W  (REC_W),
    .ENT_W  (ENT_W)
) u_qman_sva (
    .*
);
