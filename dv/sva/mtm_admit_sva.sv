// Admit checker

`include "mtm_defs.vh"

module mtm_admit_sva #(
    parameter QUEUE_W = `MTM_QUEUE_W,
    parameter BEAM_W  = `MTM_BEAM_W,
    parameter BUF_W   = `MTM_BUF_W,
    parameter REC_W   = `MTM_REC_W,
    parameter ENT_W   = `MTM_ENT_W,
    parameter SF_W    = BUF_W + 1 + QUEUE_W + 1,
    parameter NBUF_W  = `MTM_LEN_W - 7
) (
    input wire clk,
    input wire rst_n,
    input wire dp_rst,
    input wire init_done,

    input wire                  hdr_valid,
    input wire                  hdr_ready,
    input wire [   QUEUE_W-1:0] hdr_queue,
    input wire [`MTM_LEN_W-1:0] hdr_length,
    input wire [           1:0] hdr_color,
    input wire                  hdr_policed,

    input wire                   ib_valid,
    input wire                   ib_ready,
    input wire [`MTM_DATA_W-1:0] ib_data,
    input wire [`MTM_KEEP_W-1:0] ib_keep,
    input wire                   ib_last,
    input wire                   ib_len_error,

    input wire                      pk_valid,
    input wire                      pk_ready,
    input wire [   `MTM_DATA_W-1:0] pk_data,
    input wire [   `MTM_KEEP_W-1:0] pk_keep,
    input wire                      pk_last,
    input wire                      pk_len_error,
    input wire                      pk_first,
    input wire [QUEUE_W-BEAM_W-1:0] pk_class,
    input wire [   (1<<BEAM_W)-1:0] pk_copy_mask,
    input wire [ `MTM_REFCNT_W-1:0] pk_copies,
    input wire [       QUEUE_W-1:0] pk_owner,
    input wire [    `MTM_LEN_W-1:0] pk_length,
    input wire [  `MTM_COLOR_W-1:0] pk_color,

    input wire                  rl_valid,
    input wire                  rl_ready,
    input wire [   QUEUE_W-1:0] rl_queue,
    input wire [`MTM_LEN_W-1:0] rl_length,
    input wire                  rl_copy,
    input wire                  rl_entry,
    input wire                  rl_free,
    input wire [   QUEUE_W-1:0] rl_owner,

    input wire qf_valid,

    input wire                 host_req_valid,
    input wire                 host_req_ready,
    input wire                 host_rsp_valid,
    input wire [`MTM_RC_W-1:0] host_rsp_code,

    input wire                   drop_valid,
    input wire [`MTM_DROP_W-1:0] drop_reason,

    input wire [  SF_W-1:0] shared_free_raw,
    input wire [       1:0] shared_carry,
    input wire [   BUF_W:0] free_buffers,
    input wire [   REC_W:0] free_records,
    input wire [   ENT_W:0] free_entries,
    input wire              flag_fifo_ready,
    input wire              decide,
    input wire              admit,
    input wire              charge,
    input wire              within_reservation,
    input wire [NBUF_W-1:0] shared_need,
    input wire              commit_reserved,
    input wire              decision_space,
    input wire              release_copy,
    input wire              release_free,
    input wire [   BUF_W:0] release_beam_usage,
    input wire [   BUF_W:0] release_nbuf,
    input wire              x_release_compute,
    input wire              x_copy,
    input wire              x_free,
    input wire [   BUF_W:0] x_usage,
    input wire [   BUF_W:0] x_charged,

    input wire               free_start,
    input wire               free_pending,
    input wire [QUEUE_W-1:0] free_owner,
    input wire               x_valid,
    input wire               x_charges,
    input wire [QUEUE_W-1:0] x_addr,
    input wire               mark,
    input wire               draw,
    input wire               pk_marked
);

  `include "mtm_sva.vh"

  localparam [BUF_W:0] TOTAL_BUFFERS = 1 << BUF_W;
  localparam [REC_W:0] TOTAL_RECORDS = 1 << REC_W;
  localparam [ENT_W:0] TOTAL_ENTRIES = 1 << ENT_W;
  localparam LOW_W = BUF_W + 2;

  // The pool sum with a pending carry into its high part applied
  wire [SF_W-1:0] shared_free = shared_free_raw +
      ({{(SF_W - 2) {shared_carry[1]}}, shared_carry} << LOW_W);
  wire pool_covers_need = $signed(shared_free) >= $signed({{(SF_W - NBUF_W) {1'b0}}, shared_need});

  reg host_pending_reg;
  reg pk_inside_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      host_pending_reg <= 1'b0;
      pk_inside_reg    <= 1'b0;
    end else begin
      if (host_req_valid && host_req_ready) host_pending_reg <= 1'b1;
      else if (host_rsp_valid) host_pending_reg <= 1'b0;
      if (dp_rst) pk_inside_reg <= 1'b0;
      else if (pk_valid && pk_ready) pk_inside_reg <= !pk_last;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (reset_window);

  // Check the input handshakes
  hdr_held :
  assert property (hdr_valid && !hdr_ready && !dp_rst |=> hdr_valid);

  hdr_stable :
  assert property (hdr_valid && !hdr_ready && !dp_rst |=> $stable(
      {hdr_queue, hdr_length, hdr_color, hdr_policed}
  ));

  ib_held :
  assert property (ib_valid && !ib_ready && !dp_rst |=> ib_valid);

  ib_stable :
  assert property (ib_valid && !ib_ready && !dp_rst |=> $stable(
      {ib_data, ib_keep, ib_last, ib_len_error}
  ));

  rl_held :
  assert property (rl_valid && !rl_ready && !dp_rst |=> rl_valid);

  rl_stable :
  assert property (rl_valid && !rl_ready && !dp_rst |=> $stable(
      {rl_queue, rl_length, rl_copy, rl_entry, rl_free, rl_owner}
  ));

  // Check the output handshake and descriptor
  pk_held :
  assert property (pk_valid && !pk_ready && !dp_rst |=> pk_valid);

  pk_stable :
  assert property (pk_valid && !pk_ready && !dp_rst |=> $stable(
      {
        pk_data,
        pk_keep,
        pk_last,
        pk_len_error,
        pk_first,
        pk_class,
        pk_copy_mask,
        pk_copies,
        pk_owner,
        pk_length,
        pk_color
      }
  ));

  pk_first_at_start :
  assert property (pk_valid |-> pk_first == !pk_inside_reg);

  pk_copies_match_mask :
  assert property (pk_valid |-> pk_copies == $countones(pk_copy_mask));

  pk_owner_in_mask :
  assert property (pk_valid |-> pk_copy_mask[pk_owner[QUEUE_W-1:QUEUE_W-BEAM_W]] &&
      pk_class == pk_owner[QUEUE_W-BEAM_W-1:0]);

  pk_length_legal :
  assert property (pk_valid |-> pk_length != 0 && pk_length <= `MTM_MAX_PKT);

  // Check the host protocol
  host_one_at_a_time :
  assert property (host_pending_reg |-> !host_req_ready);

  host_reply_expected :
  assert property (host_rsp_valid |-> host_pending_reg);

  host_busy_while_initializing :
  assert property (host_rsp_valid && !init_done |-> host_rsp_code == `MTM_RC_BUSY);

  // Check FIFO levels
  flag_fifo_no_overflow :
  assert property (qf_valid |-> flag_fifo_ready);

  decision_fifo_no_overflow :
  assert property (decide |-> decision_space);

  // Check the buffer accounting
  // A host write that raises a reservation while the pool is in use can leave the
  // shared pool overcommitted. Admissions and releases must never take it below zero.
  shared_free_negative_only_by_host :
  assert property (init_done && shared_free[SF_W-1] |-> $past(
      shared_free[SF_W-1]
  ) || $past(
      commit_reserved
  ));

  shared_free_release_not_lower :
  assert property (release_free |=> $signed(shared_free) >= $signed($past(shared_free)));

  shared_free_admit_beyond_reservation :
  assert property (decide && charge && !within_reservation |-> pool_covers_need);

  shared_free_within_free :
  assert property (init_done && !shared_free[SF_W-1] |->
      shared_free[BUF_W:0] <= free_buffers && shared_free[SF_W-1:BUF_W+1] == 0);

  free_counts_full_after_init :
  assert property ($rose(
      init_done
  ) |-> free_buffers == TOTAL_BUFFERS && free_records == TOTAL_RECORDS);

  free_counts_in_range :
  assert property (free_buffers <= TOTAL_BUFFERS && free_records <= TOTAL_RECORDS &&
      free_entries <= TOTAL_ENTRIES);

  beam_usage_no_underflow :
  assert property (release_copy |-> release_beam_usage >= release_nbuf);

  queue_usage_no_underflow :
  assert property (x_release_compute && x_copy |-> x_usage >= release_nbuf);

  queue_charged_no_underflow :
  assert property (x_release_compute && x_free |-> x_charged >= release_nbuf);

  records_back_after_free :
  assert property (release_free |=> free_records != 0);

  drop_reason_legal :
  assert property (drop_valid |-> drop_reason != `MTM_DROP_AGE);

  ready_only_when_initialized :
  assert property (!init_done |-> !hdr_ready && !rl_ready);

  // The free slot holds a charged count and reservation that no other slot may change
  free_slot_word_alone :
  assert property (free_pending && x_charges |-> x_addr != free_owner);

  free_slot_one_at_a_time :
  assert property (free_start |-> !free_pending);

  // A mark comes only with an admitted copy that drew or lay above its maximum
  mark_only_admitted :
  assert property (decide && mark |-> admit);

  draw_only_on_decision :
  assert property (draw |-> decide);

  marked_packet_has_copies :
  assert property (pk_valid && pk_marked |-> pk_copies != 0);

  // Cover the decisions
  threshold_drop_seen :
  cover property (drop_valid && drop_reason == `MTM_DROP_THRESHOLD);

  exhausted_drop_seen :
  cover property (drop_valid && drop_reason == `MTM_DROP_EXHAUSTED);

  flush_drop_seen :
  cover property (drop_valid && drop_reason == `MTM_DROP_FLUSH);

  shared_pool_empty_seen :
  cover property (init_done && shared_free == 0);

  shared_pool_overcommitted_seen :
  cover property (init_done && shared_free[SF_W-1]);

  pk_stall_seen :
  cover property (pk_valid && !pk_ready);

  free_slot_used :
  cover property (free_start);

  multicast_packet_seen :
  cover property (pk_valid && pk_first && pk_copies > 1);

  marked_packet_seen :
  cover property (pk_valid && pk_first && pk_marked);

  wred_drop_seen :
  cover property (drop_valid && drop_reason == `MTM_DROP_WRED);

endmodule

bind mtm_admit mtm_admit_sva #(
    .QUEUE_W(QUEUE_W),
    .BEAM_W (BEAM_W),
    .BUF_W  (BUF_W),
    .REC_W  (REC_W),
    .ENT_W  (ENT_W),
    .NBUF_W (NBUF_W)
) u_mtm_admit_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .dp_rst            (dp_rst),
    .init_done         (init_done),
    .hdr_valid         (hdr_valid),
    .hdr_ready         (hdr_ready),
    .hdr_queue         (hdr_queue),
    .hdr_length        (hdr_length),
    .hdr_color         (hdr_color),
    .hdr_policed       (hdr_policed),
    .ib_valid          (ib_valid),
    .ib_ready          (ib_ready),
    .ib_data           (ib_data),
    .ib_keep           (ib_keep),
    .ib_last           (ib_last),
    .ib_len_error      (ib_len_error),
    .pk_valid          (pk_valid),
    .pk_ready          (pk_ready),
    .pk_data           (pk_data),
    .pk_keep           (pk_keep),
    .pk_last           (pk_last),
    .pk_len_error      (pk_len_error),
    .pk_first          (pk_first),
    .pk_class          (pk_class),
    .pk_copy_mask      (pk_copy_mask),
    .pk_copies         (pk_copies),
    .pk_owner          (pk_owner),
    .pk_length         (pk_length),
    .pk_color          (pk_color),
    .rl_valid          (rl_valid),
    .rl_ready          (rl_ready),
    .rl_queue          (rl_queue),
    .rl_length         (rl_length),
    .rl_copy           (rl_copy),
    .rl_entry          (rl_entry),
    .rl_free           (rl_free),
    .rl_owner          (rl_owner),
    .qf_valid          (qf_valid),
    .host_req_valid    (host_req_valid),
    .host_req_ready    (host_req_ready),
    .host_rsp_valid    (host_rsp_valid),
    .host_rsp_code     (host_rsp_code),
    .drop_valid        (drop_valid),
    .drop_reason       (drop_reason),
    .shared_free_raw   (u_accounts.shared_free_reg),
    .shared_carry      (u_accounts.shared_carry_reg),
    .free_buffers      (u_accounts.free_buffers_reg),
    .free_records      (u_accounts.free_records_reg),
    .free_entries      (u_accounts.free_entries_reg),
    .flag_fifo_ready   (u_flag_fifo.s_ready),
    .decide            (decide),
    .admit             (admit),
    .charge            (charge),
    .within_reservation(u_accounts.chk_within_reg),
    .shared_need       (u_accounts.shared_need_reg),
    .commit_reserved   (u_accounts.commit_reserved),
    .decision_space    (decision_space),
    .release_copy      (u_accounts.release_copy),
    .release_free      (u_accounts.release_free),
    .release_beam_usage(u_accounts.beam_usage_reg[u_accounts.rel_beam]),
    .release_nbuf      (u_accounts.rel_nbuf_count),
    .x_release_compute (x_valid_reg && phase_reg[P_DECIDE] && (x_op_reg == OP_RELEASE)),
    .x_copy            (x_copy_reg),
    .x_free            (x_free_reg),
    .x_usage           (u_accounts.x_usage),
    .x_charged         (u_accounts.x_charged),
    .free_start        (free_start),
    .free_pending      (free_pending_reg),
    .free_owner        (free_owner_reg),
    .x_valid           (x_valid_reg),
    .x_charges         (x_valid_reg && ((x_op_reg == OP_HOST) ||
                                         ((x_op_reg == OP_RELEASE) && x_free_reg))),
    .x_addr            (x_addr_reg),
    .mark              (mark),
    .draw              (w_draw),
    .pk_marked         (pk_marked)
);
