// Intake policer checker

`include "mtm_defs.vh"

module mtm_intake_policer_sva #(
    parameter POLICER_W = `MTM_POLICER_W
) (
    input wire clk,
    input wire rst_n,
    input wire dp_rst,

    input wire push_valid,
    input wire push_space,
    input wire hdr_valid,
    input wire hdr_ready,
    input wire host_req_valid,
    input wire host_req_ready,
    input wire host_rsp_valid,
    input wire ev_valid,

    input wire        init_busy,
    input wire [ 1:0] phase,
    input wire        issue,
    input wire        issue_packet,
    input wire        packet_pending,
    input wire        police_issued,
    input wire        police_done,
    input wire        host_busy,
    input wire        ram_en,
    input wire        ram_we,
    input wire        first_valid,
    input wire        first_after_last,
    input wire        first_after_second,
    input wire        second_valid,
    input wire        third_valid,
    input wire [13:0] elapsed,
    input wire        start_refill,
    input wire [ 3:0] hq_valid,
    input wire [ 3:0] hq_done,
    input wire [ 3:0] hq_issued
);

  `include "mtm_sva.vh"

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (reset_window);

  // Check the header queue
  push_has_space :
  assert property (push_valid |-> push_space);

  done_only_when_valid :
  assert property ((hq_done & ~hq_valid) == 4'd0 || dp_rst);

  issued_only_when_valid :
  assert property ((hq_issued & ~hq_valid) == 4'd0 || dp_rst);

  // Check the slot plan: operations start only at phase 0 and every write falls in
  // phase 2
  issue_at_slot_start :
  assert property (issue |-> phase == 2'd0 && !init_busy);

  packet_first :
  assert property (issue && !issue_packet |-> !packet_pending);

  // Police each header once. The pointer comes round a full queue to an entry that
  // is still in flight.
  packet_issued_once :
  assert property (issue_packet |-> !police_issued);

  write_after_start :
  assert property (!init_busy && ram_en && ram_we |-> phase == 2'd2);

  // No refill time wraps: every operation finds its policer updated within half the
  // range of the time field
  elapsed_in_range :
  assert property (start_refill |-> elapsed < 14'd8192);

  // Check that a bypass names an operation still in flight
  bypass_has_source :
  assert property (start_refill && first_after_last |-> second_valid);

  bypass_second_has_source :
  assert property (start_refill && first_after_second |-> third_valid);

  // Check the host handshake
  host_one_at_a_time :
  assert property (host_req_valid && host_req_ready |=> !host_req_ready throughout host_rsp_valid [-> 1]);

  host_answer_needs_request :
  assert property (host_rsp_valid |-> host_busy || $past(host_req_valid && host_req_ready));

  // Raise a drop event only for a header that left in the cycle before. Headers held
  // back and then taken in a row give events in a row, at most one a cycle.
  ev_after_header :
  assert property (ev_valid |-> $past(hdr_valid && hdr_ready));

  // Cover the bypass and the corners
  bypass_seen :
  cover property (first_valid && first_after_last);

  bypass_second_seen :
  cover property (first_valid && first_after_second && !first_after_last);

  host_during_traffic_seen :
  cover property (host_req_valid && host_req_ready && |hq_valid);

  queue_full_seen :
  cover property (hq_valid == 4'hF);

  pointer_wait_seen :
  cover property (police_issued && !police_done);

endmodule

bind mtm_intake_policer mtm_intake_policer_sva #(
    .POLICER_W(POLICER_W)
) u_mtm_intake_policer_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .dp_rst            (dp_rst),
    .push_valid        (push_valid),
    .push_space        (push_space),
    .hdr_valid         (hdr_valid),
    .hdr_ready         (hdr_ready),
    .host_req_valid    (host_req_valid),
    .host_req_ready    (host_req_ready),
    .host_rsp_valid    (host_rsp_valid),
    .ev_valid          (ev_valid),
    .init_busy         (init_busy_reg),
    .phase             (phase_reg),
    .issue             (issue),
    .issue_packet      (issue_packet),
    .packet_pending    (packet_pending),
    .police_issued     (hq_issued_reg[police_ptr_reg]),
    .police_done       (hq_done_reg[police_ptr_reg]),
    .host_busy         (host_busy_reg),
    .ram_en            (ram_en),
    .ram_we            (ram_we),
    .first_valid       (first_valid_reg),
    .first_after_last  (first_after_last_reg),
    .first_after_second(first_after_second_reg),
    .second_valid      (second_valid_reg),
    .third_valid       (third_valid_reg),
    .elapsed           (first_time_reg - last_time),
    .start_refill      (start_refill),
    .hq_valid          (hq_valid_reg),
    .hq_done           (hq_done_reg),
    .hq_issued         (hq_issued_reg)
);
