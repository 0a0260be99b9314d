// Reader checker

`include "mtm_defs.vh"

module mtm_deq_sva #(
    parameter QUEUE_W = 8,
    parameter BEAM_W  = 5,
    parameter BUF_W   = 15,
    parameter REC_W   = 14,
    parameter EVENT_SLOTS = 16
) (
    input wire clk,
    input wire rst_n,
    input wire dp_rst,
    input wire dp_stop,
    input wire idle,

    input wire               pc_valid,
    input wire               pc_ready,
    input wire [QUEUE_W-1:0] pc_queue,
    input wire [  REC_W-1:0] pc_record,
    input wire [       13:0] pc_length,

    input wire             rr_req_valid,
    input wire             rr_req_ready,
    input wire [REC_W-1:0] rr_req_record,
    input wire             rr_rsp_valid,
    input wire [     13:0] rr_rsp_length,
    input wire             rr_rsp_error,

    input wire               dd_valid,
    input wire               dd_ready,
    input wire [  REC_W-1:0] dd_record,
    input wire [QUEUE_W-1:0] dd_queue,
    input wire [  BUF_W-1:0] dd_tail,
    input wire               dd_tail_valid,
    input wire               dd_poison,

    input wire             nb_req_valid,
    input wire             nb_req_ready,
    input wire [BUF_W-1:0] nb_req_buffer,
    input wire             nb_rsp_valid,

    input wire        m_axi_arvalid,
    input wire        m_axi_arready,
    input wire [ 3:0] m_axi_arid,
    input wire [31:0] m_axi_araddr,
    input wire [ 7:0] m_axi_arlen,
    input wire [ 2:0] m_axi_arsize,
    input wire [ 1:0] m_axi_arburst,
    input wire        m_axi_rvalid,
    input wire        m_axi_rready,
    input wire        m_axi_rlast,

    input wire        m_axis_tvalid,
    input wire         m_axis_tready,
    input wire [127:0] m_axis_tdata,
    input wire [ 15:0] m_axis_tkeep,
    input wire        m_axis_tlast,
    input wire [ 4:0] m_axis_tdest,
    input wire [10:0] m_axis_tuser,

    input wire        sc_valid,
    input wire [13:0] sc_length,
    input wire [13:0] sc_sent,
    input wire        ev_valid,
    input wire [ 2:0] ev_kind,
    input wire        ev_free,
    input wire [ 1:0] ch_free_count,
    input wire [ 3:0] charge_free_reg,
    input wire [ 4:0] event_free_reg,
    input wire        first_beat,
    input wire        event_take,

    input wire       rsp_valid_reg,
    input wire       rec_s_ready,
    input wire       track_push,
    input wire       track_s_ready,
    input wire [4:0] track_count,
    input wire       track_m_valid,
    input wire       track_marker,
    input wire       abort_room,
    input wire       r_abort_now,
    input wire       abort_s_ready,
    input wire       abort_m_valid,
    input wire       out_skip,
    input wire [2:0] rr_wait_reg,
    input wire       nb_wait_reg,
    input wire [3:0] r_beat_reg,
    input wire [3:0] track_beats_m1,
    input wire [8:0] room_free_reg,
    input wire [8:0] stage_wr_reg,
    input wire [8:0] stage_rd_reg,
    input wire       stage_fetched_reg,
    input wire       stage_rd_en,
    input wire [7:0] stage_rd_addr,
    input wire [5:0] wr_ptr_reg,
    input wire [5:0] rd_ptr_reg,
    input wire [5:0] out_ptr_reg,
    input wire [5:0] dd_ptr_reg
);

  `include "mtm_sva.vh"

  // Stay disabled for one cycle after dp_rst, because the partners drop their valids then
  reg dp_rst_seen;

  always @(posedge clk) begin
    dp_rst_seen <= dp_rst;
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (reset_window || dp_rst || dp_rst_seen);

  wire [5:0] ring_written = wr_ptr_reg - out_ptr_reg;
  wire [5:0] ring_read = wr_ptr_reg - rd_ptr_reg;
  wire [5:0] ring_unfreed = wr_ptr_reg - dd_ptr_reg;
  wire [5:0] dd_behind_read = rd_ptr_reg - dd_ptr_reg;
  wire [8:0] staged = stage_wr_reg - stage_rd_reg;

  // Hold payloads while stalled
  pc_held :
  assert property (pc_valid && !pc_ready |=> pc_valid && $stable({pc_queue, pc_record, pc_length}));

  rr_req_held :
  assert property (rr_req_valid && !rr_req_ready |=> rr_req_valid && $stable(rr_req_record));

  dd_held :
  assert property (dd_valid && !dd_ready |=> dd_valid && $stable(
      {dd_record, dd_queue, dd_tail, dd_tail_valid, dd_poison}
  ));

  nb_req_held :
  assert property (nb_req_valid && !nb_req_ready |=> nb_req_valid && $stable(nb_req_buffer));

  // The error log names the buffer of the link read from nb_req_buffer
  nb_req_kept_for_response :
  assert property (nb_wait_reg |-> $stable(nb_req_buffer));

  ar_held :
  assert property (m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_araddr, m_axi_arlen}
  ));

  axis_held :
  assert property (m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      {m_axis_tdata, m_axis_tkeep, m_axis_tlast, m_axis_tdest, m_axis_tuser}
  ));

  // Check the read requests
  ar_shape :
  assert property (m_axi_arvalid |-> m_axi_arid == 4'd0 && m_axi_arsize == 3'd4 &&
      m_axi_arburst == 2'b01 && m_axi_arlen <= 8'd15 && m_axi_araddr[7:0] == 8'd0);

  no_new_ar_when_stopped :
  assert property (dp_stop && !m_axi_arvalid |=> !dp_stop || !m_axi_arvalid);

  rlast_matches_tracker :
  assert property (m_axi_rvalid && m_axi_rready |-> m_axi_rlast == (r_beat_reg == track_beats_m1));

  // Check FIFOs and responses against what is in flight
  record_fifo_has_room :
  assert property (rsp_valid_reg |-> rec_s_ready);

  tracker_has_room :
  assert property (track_push |-> track_s_ready);

  // The FIFO holds entries only behind a full head, so the tracker never holds more than 32
  tracker_in_range :
  assert property (track_count <= 5'd31 && (track_count == 5'd0 || track_m_valid));

  rready_from_head :
  assert property (m_axi_rready == (track_m_valid && !track_marker && $past(abort_room)));

  // Check the stage ends of aborted copies
  abort_has_room :
  assert property (r_abort_now && !dp_stop |-> abort_s_ready);

  skip_has_stage_end :
  assert property (out_skip |-> abort_m_valid);

  record_response_expected :
  assert property (rr_rsp_valid |-> rr_wait_reg != 3'd0);

  link_response_expected :
  assert property (nb_rsp_valid |-> nb_wait_reg);

  // Check staging room and the copy ring
  room_in_range :
  assert property (room_free_reg <= 9'd256 && {1'b0, staged} + {1'b0, room_free_reg} <= 10'd256);

  ring_in_range :
  assert property (ring_written <= 6'd32 && ring_unfreed <= 6'd32 && ring_read <= ring_unfreed &&
      dd_behind_read <= ring_unfreed);

  // Check the staging fetch. The word on the RAM output is the one at the read pointer,
  // and a read never meets the write of its own word.
  fetch_only_written :
  assert property (stage_fetched_reg |-> staged != 9'd0);

  wire [7:0] fetch_offset = stage_rd_addr - stage_rd_reg[7:0];

  fetch_after_write :
  assert property (stage_rd_en |-> {1'b0, fetch_offset} < staged);

  // Check the output stream
  keep_full_before_last :
  assert property (m_axis_tvalid && !m_axis_tlast |-> m_axis_tkeep == 16'hFFFF);

  keep_from_lane_zero :
  assert property (m_axis_tvalid |-> m_axis_tkeep[0] &&
      ((m_axis_tkeep & (m_axis_tkeep + 16'd1)) == 16'd0));

  error_ends_packet :
  assert property (m_axis_tvalid && m_axis_tuser[0] |-> m_axis_tlast && m_axis_tkeep == 16'hFFFF);

  reg in_packet;
  reg [4:0] packet_dest;
  reg [9:0] packet_user;

  always @(posedge clk) begin
    if (!rst_n || dp_rst) begin
      in_packet <= 1'b0;
    end else if (m_axis_tvalid && m_axis_tready) begin
      in_packet <= !m_axis_tlast;
      if (!in_packet) begin
        packet_dest <= m_axis_tdest;
        packet_user <= m_axis_tuser[10:1];
      end
    end
  end

  no_interleave :
  assert property (m_axis_tvalid && in_packet |-> m_axis_tdest == packet_dest &&
      m_axis_tuser[10:1] == packet_user);

  // Check copy events
  sent_within_length :
  assert property (sc_valid |-> sc_sent <= sc_length);

  sent_needs_close :
  assert property (ev_valid && ev_kind == `MTM_EV_SENT |-> sc_valid && sc_sent == sc_length);

  // Check the charge and event slots
  charge_slots_in_range :
  assert property (charge_free_reg <= `MTM_CHARGE_SLOTS);

  charge_slot_held :
  assert property (first_beat |-> charge_free_reg != 0);

  charge_slots_restart :
  assert property (dp_rst |=> charge_free_reg == `MTM_CHARGE_SLOTS && ch_free_count == 0);

  event_slots_in_range :
  assert property (event_free_reg <= EVENT_SLOTS);

  event_slot_held :
  assert property (event_take |-> event_free_reg != 0);

  // Compare with the cycle before, because idle is registered and stays high for one
  // cycle after dp_stop falls
  idle_means_quiet :
  assert property (idle |-> $past(
      dp_stop && !m_axi_arvalid && !m_axis_tvalid && !rr_req_valid && !nb_req_valid
  ));

  // Compare the record length with the popped length, in request order
  integer length_queue[$];

  always @(posedge clk) begin
    if (!rst_n || dp_rst) begin
      length_queue.delete();
    end else begin
      if (rr_rsp_valid && length_queue.size() != 0) begin
        if (!rr_rsp_error && rr_rsp_length != length_queue[0]) begin
          $error("record length %0d differs from the popped length %0d", rr_rsp_length,
                 length_queue[0]);
        end
        void'(length_queue.pop_front());
      end
      if (pc_valid && pc_ready) begin
        length_queue.push_back(pc_length);
      end
    end
  end

endmodule

bind mtm_deq mtm_deq_sva #(
    .QUEUE_W(QUEUE_W),
    .BEAM_W (BEAM_W),
    .BUF_W  (BUF_W),
    .REC_W  (REC_W),
    .EVENT_SLOTS(EVENT_SLOTS)
) u_mtm_deq_sva (
    .*,
    .nb_wait_reg  (u_reader.nb_wait_reg),
    .room_free_reg(u_reader.room_free_reg),
    .stage_rd_reg (u_output.stage_rd_reg),
    .stage_fetched_reg(u_output.stage_fetched_reg),
    .charge_free_reg(u_output.charge_free_reg),
    .event_free_reg(u_output.event_free_reg),
    .first_beat   (u_output.first_beat),
    .event_take   (u_output.event_take)
);
