// Enqueue unit checks

module mtm_enq_sva #(
    parameter QUEUE_W = 8,
    parameter BUF_W   = 15,
    parameter REC_W   = 14
) (
    input wire               clk,
    input wire               rst_n,
    input wire               dp_rst,
    input wire               dp_stop,
    input wire               init_done,
    input wire               idle,
    input wire               pk_valid,
    input wire               pk_ready,
    input wire               pk_first,
    input wire               pk_last,
    input wire [      127:0] pk_data,
    input wire [       13:0] pk_length,
    input wire               ab_valid,
    input wire               ab_ready,
    input wire [  BUF_W-1:0] ab_buffer,
    input wire               lw_valid,
    input wire               lw_ready,
    input wire [  BUF_W-1:0] lw_buffer,
    input wire [  BUF_W-1:0] lw_next,
    input wire               cr_valid,
    input wire               cr_ready,
    input wire [  BUF_W-1:0] cr_head,
    input wire [        5:0] cr_count,
    input wire [  BUF_W-1:0] cr_tail,
    input wire               cr_tail_valid,
    input wire               m_axi_awvalid,
    input wire               m_axi_awready,
    input wire [       31:0] m_axi_awaddr,
    input wire [        7:0] m_axi_awlen,
    input wire               m_axi_wvalid,
    input wire               m_axi_wready,
    input wire [      127:0] m_axi_wdata,
    input wire [       15:0] m_axi_wstrb,
    input wire               m_axi_wlast,
    input wire               m_axi_bvalid,
    input wire               m_axi_bready,
    input wire [        1:0] m_axi_bresp,
    input wire               eq_valid,
    input wire               eq_ready,
    input wire [QUEUE_W-1:0] eq_queue,
    input wire [  REC_W-1:0] eq_record,
    input wire [       13:0] eq_length,
    input wire               rr_req_valid,
    input wire               rr_req_ready,
    input wire [  REC_W-1:0] rr_req_record,
    input wire               rr_rsp_valid,
    input wire               dd_valid,
    input wire               dd_ready,
    input wire [  REC_W-1:0] dd_record,
    input wire [QUEUE_W-1:0] dd_queue,
    input wire               dd_poison,
    input wire               qd_valid,
    input wire               qd_ready,
    input wire [  REC_W-1:0] qd_record,
    input wire [QUEUE_W-1:0] qd_queue,
    input wire               rl_valid,
    input wire               rl_ready,
    input wire [QUEUE_W-1:0] rl_queue,
    input wire [       13:0] rl_length,
    input wire               rl_copy,
    input wire               rl_entry,
    input wire               rl_free,
    input wire               ev_valid,
    input wire               ev_free,
    input wire [        4:0] ev_slots,
    input wire [        1:0] ev_promised,
    input wire               ev_slot_take,
    input wire               enqueue_blocked,
    input wire [        5:0] writer_outstanding,
    input wire [        1:0] writer_mode,
    input wire               writer_give_up,
    input wire               writer_bresp_take,
    input wire               writer_packet_pop,
    input wire               record_give_up,
    input wire               enqueue_stalled,
    input wire               grant_read,
    input wire               grant_decrement,
    input wire               grant_write,
    input wire               grant_list,
    input wire               dec_read,
    input wire               dec_ram,
    input wire               dec_decode,
    input wire               dec_write,
    input wire               dec_valid_word,
    input wire               dec_word_ok,
    input wire [        5:0] dec_old_count,
    input wire               rr_forward,
    input wire               list_queued,
    input wire               list_write,
    input wire               list_data_ok
);

  `include "mtm_sva.vh"

  // Extend the datapath reset by a cycle, so that no check starts in the reset cycle
  reg dp_rst_seen;
  always @(posedge clk) dp_rst_seen <= dp_rst;
  wire in_reset = reset_window || dp_rst || dp_rst_seen;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (in_reset);

  // Hold payloads while a transfer waits
  property held(valid, ready, payload);
    valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  pk_stable :
  assert property (held(pk_valid, pk_ready, {pk_data, pk_first, pk_last, pk_length}));
  ab_stable :
  assert property (held(ab_valid, ab_ready, ab_buffer));
  lw_stable :
  assert property (held(lw_valid, lw_ready, {lw_buffer, lw_next}));
  cr_stable :
  assert property (held(cr_valid, cr_ready, {cr_head, cr_count, cr_tail, cr_tail_valid}));
  aw_stable :
  assert property (held(m_axi_awvalid, m_axi_awready, {m_axi_awaddr, m_axi_awlen}));
  w_stable :
  assert property (held(m_axi_wvalid, m_axi_wready, {m_axi_wdata, m_axi_wstrb, m_axi_wlast}));
  b_stable :
  assert property (held(m_axi_bvalid, m_axi_bready, m_axi_bresp));
  eq_stable :
  assert property (held(eq_valid, eq_ready, {eq_queue, eq_record, eq_length}));
  rr_stable :
  assert property (held(rr_req_valid, rr_req_ready, rr_req_record));
  dd_stable :
  assert property (held(dd_valid, dd_ready, {dd_record, dd_queue, dd_poison}));
  qd_stable :
  assert property (held(qd_valid, qd_ready, {qd_record, qd_queue}));
  rl_stable :
  assert property (held(rl_valid, rl_ready, {rl_queue, rl_length, rl_copy, rl_entry, rl_free}));

  // Mark packet starts only on the first beat
  first_beat_marked :
  assert property (pk_valid && writer_mode == 2'd0 |-> pk_first);
  later_beat_unmarked :
  assert property (pk_valid && (writer_mode == 2'd1 || writer_mode == 2'd2) |-> !pk_first);

  // Keep within the write window and quiet while not ready
  outstanding_limit :
  assert property (writer_outstanding <= 6'd32);
  idle_means_no_writes :
  assert property (idle |-> writer_outstanding == 6'd0 && !m_axi_awvalid && !m_axi_wvalid);
  quiet_before_init :
  assert property (!init_done |->
      !pk_ready && !m_axi_bready && !rr_req_ready && !dd_ready && !qd_ready);
  no_start_in_stop :
  assert property (dp_stop && pk_valid && writer_mode == 2'd0 |-> !pk_ready);

  // Take no write response while the oldest packet leaves. The writer charges a failed
  // response one cycle late and relies on this to give it to the right packet.
  no_response_at_pop :
  assert property (!(writer_bresp_take && writer_packet_pop));

  // Give up a wait only while the datapath stops
  buffer_wait_ends_in_stop :
  assert property (writer_give_up |-> $past(dp_stop));
  record_wait_ends_in_stop :
  assert property (record_give_up |-> $past(dp_stop));
  enqueue_wait_ends_in_stop :
  assert property (enqueue_stalled |-> $past(dp_stop));

  // Give the record RAM to one access at a time, and its write slot to the decrement
  one_record_access :
  assert property ($onehot0({grant_read, grant_decrement, grant_write, grant_list}));
  decrement_owns_write_slot :
  assert property (dec_write |-> !grant_read && !grant_decrement && !grant_write && !grant_list);
  one_decrement_in_flight :
  assert property (dec_read || dec_ram || dec_decode || dec_write |-> !grant_decrement);
  decrement_sequence :
  assert property (grant_decrement |=> dec_read ##1 dec_ram ##1 dec_decode ##1 dec_write);
  no_decrement_below_zero :
  assert property (dec_decode && dec_word_ok |-> dec_old_count != 6'd0);

  // Keep new records behind queued free-list requests, and write links as links
  new_record_behind_list :
  assert property (grant_write |-> !list_queued);
  list_writes_link :
  assert property (grant_list && list_write |-> list_data_ok);

  // See a record read pass a poisoning decrement
  read_passes_poison :
  cover property (rr_forward);

  // Enqueue only behind the record write
  enqueue_after_write :
  assert property ($rose(eq_valid) |-> $past(grant_write, 2) || $past(enqueue_blocked));

  // Keep the event slots within the statistics unit's FIFO
  event_slots_in_range :
  assert property (disable iff (reset_window) ev_slots <= 5'd16);
  event_slot_held :
  assert property (disable iff (reset_window) ev_slot_take |-> ev_slots > ev_promised);
  event_slot_promised :
  assert property (disable iff (reset_window) ev_valid |-> ev_slots != 5'd0);

  // Keep releases well formed
  release_has_copy :
  assert property (rl_valid |-> rl_copy);
  chain_not_empty :
  assert property (cr_valid |-> cr_count != 6'd0);

  // Answer every record read once, in order
  int unsigned rr_open;
  always @(posedge clk) begin
    if (in_reset) begin
      rr_open <= 0;
    end else begin
      rr_open <= rr_open + (rr_req_valid && rr_req_ready) - rr_rsp_valid;
    end
  end

  rr_no_extra_response :
  assert property (rr_rsp_valid |-> rr_open != 0);

endmodule

bind mtm_enq mtm_enq_sva #(
    .QUEUE_W(QUEUE_W),
    .BUF_W  (BUF_W),
    .REC_W  (REC_W)
) u_enq_sva (
    .writer_outstanding(u_writer.outstanding_reg),
    .writer_mode(u_writer.mode_reg),
    .writer_give_up(u_writer.give_up),
    .writer_bresp_take(u_writer.bresp_take),
    .writer_packet_pop(u_writer.packet_pop),
    .record_give_up(record_give_up),
    .enqueue_stalled(enqueue_stalled),
    .grant_read(u_records.grant_read),
    .grant_decrement(u_records.grant_decrement),
    .grant_write(u_records.grant_write),
    .grant_list(u_records.grant_list),
    .dec_read(u_records.dec_read_reg),
    .dec_ram(u_records.dec_ram_reg),
    .dec_decode(u_records.dec_decode_reg),
    .dec_write(u_records.dec_write_reg),
    .dec_valid_word(u_records.dec_valid_word),
    .dec_word_ok(!u_records.word_double_error),
    .dec_old_count(u_records.word_refcnt),
    .rr_forward(u_records.forward_poison_reg[2]),
    .list_queued(u_records.list_access_valid),
    .list_write(u_records.list_access_write),
    .list_data_ok(u_records.ram_data == u_records.link_data),
    .ev_slots(ev_slots_reg),
    .ev_promised(ev_promised_reg),
    .enqueue_blocked(u_records.enqueue_busy_reg && !u_records.enqueue_wait_reg &&
        !u_records.enqueue_show),
    .*
);
