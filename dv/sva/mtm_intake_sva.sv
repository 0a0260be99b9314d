// Intake checker

`include "mtm_defs.vh"

module mtm_intake_sva #(
    parameter QUEUE_W = `MTM_QUEUE_W,
    parameter BEAM_W  = `MTM_BEAM_W,
    parameter GROUP_W = `MTM_GROUP_W
) (
    input wire clk,
    input wire rst_n,
    input wire dp_rst,
    input wire accept_enable,

    input wire                       s_axis_tvalid,
    input wire                       s_axis_tready,
    input wire [    `MTM_DATA_W-1:0] s_axis_tdata,
    input wire [    `MTM_KEEP_W-1:0] s_axis_tkeep,
    input wire                       s_axis_tlast,
    input wire [`MTM_TUSER_IN_W-1:0] s_axis_tuser,

    input wire                    hdr_valid,
    input wire                    hdr_ready,
    input wire [     QUEUE_W-1:0] hdr_queue,
    input wire [      BEAM_W-1:0] hdr_beam,
    input wire                    hdr_mcast,
    input wire [     GROUP_W-1:0] hdr_group,
    input wire [`MTM_COLOR_W-1:0] hdr_color,
    input wire [  `MTM_LEN_W-1:0] hdr_length,
    input wire                    hdr_policed,
    input wire [             3:0] hdr_ip_version,
    input wire [             1:0] hdr_ecn,

    input wire                   ib_valid,
    input wire                   ib_ready,
    input wire [`MTM_DATA_W-1:0] ib_data,
    input wire [`MTM_KEEP_W-1:0] ib_keep,
    input wire                   ib_last,
    input wire                   ib_len_error,

    input wire meta_error,

    input wire       in_packet,
    input wire [6:0] reserved,
    input wire [6:0] stored,
    input wire       rd_pending,
    input wire [1:0] out_count,
    input wire       push_header,
    input wire       hdr_space,
    input wire       s1_valid,
    input wire       s1_first,
    input wire       write_beat,
    input wire       release_slot,

    input wire [                          `MTM_KEEP_W-1:0] s1_keep,
    input wire                                             s1_last,
    input wire [    `MTM_TU_QUEUE_MSB-`MTM_TU_QUEUE_LSB:0] s1_queue,
    input wire [      `MTM_TU_BEAM_MSB-`MTM_TU_BEAM_LSB:0] s1_beam,
    input wire                                             s1_mcast,
    input wire [                              GROUP_W-1:0] s1_group,
    input wire [                         `MTM_COLOR_W-1:0] s1_color,
    input wire [                           `MTM_LEN_W-1:0] s1_length,
    input wire                                             s1_police,
    input wire [`MTM_TU_POLICER_MSB-`MTM_TU_POLICER_LSB:0] s1_policer
);

  `include "mtm_sva.vh"

  localparam BUF_DEPTH = 64;
  localparam OUT_DEPTH = 3;

  wire accept_first = s_axis_tvalid && s_axis_tready && !in_packet;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (reset_window);

  // Check the input handshake
  s_axis_held :
  assert property (s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid);

  s_axis_stable :
  assert property (s_axis_tvalid && !s_axis_tready |=> $stable(
      {s_axis_tdata, s_axis_tkeep, s_axis_tlast, s_axis_tuser}
  ));

  // Check the output handshakes
  hdr_held :
  assert property (hdr_valid && !hdr_ready && !dp_rst |=> hdr_valid);

  hdr_stable :
  assert property (hdr_valid && !hdr_ready && !dp_rst |=> $stable(
      {
        hdr_queue,
        hdr_beam,
        hdr_mcast,
        hdr_group,
        hdr_color,
        hdr_length,
        hdr_policed,
        hdr_ip_version,
        hdr_ecn
      }
  ));

  ib_held :
  assert property (ib_valid && !ib_ready && !dp_rst |=> ib_valid);

  ib_stable :
  assert property (ib_valid && !ib_ready && !dp_rst |=> $stable(
      {ib_data, ib_keep, ib_last, ib_len_error}
  ));

  // Check packet starts
  start_spacing :
  assert property (accept_first |=> !accept_first [* 5]);

  start_needs_enable :
  assert property (!in_packet && !accept_enable |-> !s_axis_tready);

  // Check the buffer and FIFO levels
  reserved_in_range :
  assert property (reserved <= BUF_DEPTH);

  stored_within_reserved :
  assert property (stored <= reserved);

  output_fifo_no_overflow :
  assert property (rd_pending |-> out_count < OUT_DEPTH);

  header_fifo_no_overflow :
  assert property (push_header |-> hdr_space);

  // Check what leaves
  policed_is_red :
  assert property (hdr_valid && hdr_policed |-> hdr_color == `MTM_COLOR_RED);

  header_queue_on_beam :
  assert property (hdr_valid && !hdr_mcast |-> hdr_queue[QUEUE_W-1:QUEUE_W-BEAM_W] == hdr_beam);

  header_length_legal :
  assert property (hdr_valid |-> hdr_length != 0 && hdr_length <= `MTM_MAX_PKT);

  len_error_on_last :
  assert property (ib_valid && ib_len_error |-> ib_last);

  meta_error_single :
  assert property (meta_error |=> !meta_error);

  meta_error_no_header :
  assert property (s1_valid && s1_first && push_header |=> !meta_error);

  outputs_known :
  assert property (!$isunknown({s_axis_tready, hdr_valid, ib_valid, meta_error}));

  // Check the first stage, whose fields have no reset and load while no beat is held
  stage_control_known :
  assert property (!$isunknown(
      {s1_valid, write_beat, release_slot, push_header, reserved, stored}
  ));

  stage_fields_known :
  assert property (s1_valid |-> !$isunknown(
      {
        s1_first,
        s1_keep,
        s1_last,
        s1_queue,
        s1_beam,
        s1_mcast,
        s1_group,
        s1_color,
        s1_length,
        s1_police,
        s1_policer
      }
  ));

  // Cover the corners
  buffer_full_seen :
  cover property (reserved == BUF_DEPTH);

  header_stall_seen :
  cover property (hdr_valid && !hdr_ready);

  back_to_back_starts_seen :
  cover property (accept_first ##6 accept_first);

  len_error_seen :
  cover property (ib_valid && ib_ready && ib_len_error);

  meta_error_seen :
  cover property (meta_error);

endmodule

bind mtm_intake mtm_intake_sva #(
    .QUEUE_W(QUEUE_W),
    .BEAM_W (BEAM_W),
    .GROUP_W(GROUP_W)
) u_mtm_intake_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .dp_rst        (dp_rst),
    .accept_enable (accept_enable),
    .s_axis_tvalid (s_axis_tvalid),
    .s_axis_tready (s_axis_tready),
    .s_axis_tdata  (s_axis_tdata),
    .s_axis_tkeep  (s_axis_tkeep),
    .s_axis_tlast  (s_axis_tlast),
    .s_axis_tuser  (s_axis_tuser),
    .hdr_valid     (hdr_valid),
    .hdr_ready     (hdr_ready),
    .hdr_queue     (hdr_queue),
    .hdr_beam      (hdr_beam),
    .hdr_mcast     (hdr_mcast),
    .hdr_group     (hdr_group),
    .hdr_color     (hdr_color),
    .hdr_length    (hdr_length),
    .hdr_policed   (hdr_policed),
    .hdr_ip_version(hdr_ip_version),
    .hdr_ecn       (hdr_ecn),
    .ib_valid      (ib_valid),
    .ib_ready      (ib_ready),
    .ib_data       (ib_data),
    .ib_keep       (ib_keep),
    .ib_last       (ib_last),
    .ib_len_error  (ib_len_error),
    .meta_error    (meta_error),
    .in_packet     (in_packet_reg),
    .reserved      (reserved_reg),
    .stored        (stored_reg),
    .rd_pending    (rd_pending_reg),
    .out_count     (out_count),
    .push_header   (push_header),
    .hdr_space     (hdr_space),
    .s1_valid      (s1_valid_reg),
    .s1_first      (s1_first_reg),
    .write_beat    (write_beat),
    .release_slot  (release_slot),
    .s1_keep       (s1_keep_reg),
    .s1_last       (s1_last_reg),
    .s1_queue      (s1_queue_reg),
    .s1_beam       (s1_beam_reg),
    .s1_mcast      (s1_mcast_reg),
    .s1_group      (s1_group_reg),
    .s1_color      (s1_color_reg),
    .s1_length     (s1_length_reg),
    .s1_police     (s1_police_reg),
    .s1_policer    (s1_policer_reg)
);
