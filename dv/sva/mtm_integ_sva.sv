// Integrity unit checker

`include "mtm_defs.vh"

module mtm_integ_sva #(
    parameter QUEUE_W = 8
) (
    input wire clk,
    input wire rst_n,
    input wire dp_rst,

    input wire [2:0] sc_req_valid,
    input wire [2:0] sc_req_ready,
    input wire [2:0] sc_wait,
    input wire [2:0] sc_rsp_valid,
    input wire       log_lost,
    input wire [4:0] log_room,
    input wire [3:0] log_written,
    input wire [3:0] ordered_count,
    input wire [8:0] stage_valid,
    input wire [8:0] stage_keep,
    input wire [9*20-1:0] stage_entries,
    input wire [3:0] known_valid,
    input wire [4*18-1:0] known_words,
    input wire [4:0] errlog_count,
    input wire [31:0] errlog_head,
    input wire [31:0] scrub_corrected,
    input wire [31:0] scrub_uncorrectable,
    input wire [3:0] corrected_step,
    input wire [3:0] uncorrectable_step,
    input wire       audit_done,
    input wire       qr_valid,
    input wire       qr_ready,

    input wire                      read_error_valid,
    input wire [       QUEUE_W-1:0] read_error_queue,
    input wire                      dec_error_valid,
    input wire [       QUEUE_W-1:0] dec_error_queue,
    input wire [(1<<QUEUE_W)-1:0]   quarantine_wait
);

  `include "mtm_sva.vh"

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (reset_window);

  // Check the scrub channels: one word in flight per RAM, and no answer unasked
  genvar ram;
  generate
    for (ram = 0; ram < 3; ram = ram + 1) begin : g_channel
      one_word_at_a_time :
      assert property (sc_wait[ram] |-> !sc_req_valid[ram]);

      answer_needs_request :
      assert property (sc_rsp_valid[ram] && !dp_rst |-> sc_wait[ram]);

      scrub_answer_seen :
      cover property (sc_req_valid[ram] && sc_req_ready[ram] ##[1:8] sc_rsp_valid[ram]);
    end
  endgenerate

  // Recompute which staged entries are kept from the list as it stands now, and compare
  // with the flags registered a cycle ahead
  function [17:0] word_of;
    input [19:0] entry;
    begin
      word_of = {entry[19:18], entry[15:0]};
    end
  endfunction

  reg [8:0] stage_double;
  reg [8:0] expected_repeat;
  integer check;
  integer slot;
  integer earlier;

  always @(*) begin
    for (check = 0; check < 9; check = check + 1) begin
      stage_double[check] = stage_valid[check] &&
          stage_entries[check*20+16+:2] == `MTM_ERR_KIND_UNCORRECTABLE;
      expected_repeat[check] = 1'b0;
      for (slot = 0; slot < 4; slot = slot + 1) begin
        if (known_valid[slot] &&
            known_words[slot*18+:18] == word_of(stage_entries[check*20+:20])) begin
          expected_repeat[check] = 1'b1;
        end
      end
      for (earlier = 0; earlier < check; earlier = earlier + 1) begin
        if (stage_double[earlier] &&
            word_of(stage_entries[earlier*20+:20]) == word_of(stage_entries[check*20+:20])) begin
          expected_repeat[check] = 1'b1;
        end
      end
    end
  end

  keep_flags_ahead :
  assert property (stage_keep == (stage_valid & ~(stage_double & expected_repeat)));

  repeat_dropped :
  cover property (|(stage_double & ~stage_keep));

  // Check the log
  lost_only_when_full :
  assert property (log_lost |-> log_room == {1'b0, log_written});

  batch_within_sources :
  assert property (ordered_count <= 4'd9);

  batch_written_with_room :
  assert property (!log_lost |-> log_written == ordered_count);

  log_within_depth :
  assert property (errlog_count <= 5'd16);

  head_valid_when_filled :
  assert property (errlog_head[31] == (errlog_count != 5'd0));

  counters_only_rise :
  assert property ($past(rst_n) |-> scrub_corrected >= $past(scrub_corrected) &&
                   scrub_uncorrectable >= $past(scrub_uncorrectable));

  // Check that each counter, kept in pieces, moves by exactly its registered step
  function [31:0] saturated_sum;
    input [31:0] count;
    input [3:0] step;
    reg [32:0] sum;
    begin
      sum = {1'b0, count} + {29'd0, step};
      saturated_sum = sum[32] ? 32'hFFFF_FFFF : sum[31:0];
    end
  endfunction

  corrected_steps :
  assert property ($past(rst_n) |->
                   scrub_corrected == saturated_sum($past(scrub_corrected), $past(corrected_step)));

  uncorrectable_steps :
  assert property ($past(rst_n) |->
                   scrub_uncorrectable ==
                   saturated_sum($past(scrub_uncorrectable), $past(uncorrectable_step)));

  audit_kept :
  assert property (audit_done && !dp_rst |=> audit_done || $past(dp_rst));

  // Check the quarantine handshake
  quarantine_held :
  assert property (qr_valid && !qr_ready && !dp_rst |=> qr_valid);

  // Check that every quarantine request waits for the queue manager
  read_request_kept :
  assert property (read_error_valid && !dp_rst |=> quarantine_wait[$past(read_error_queue)]);

  dec_request_kept :
  assert property (dec_error_valid && !dp_rst |=> quarantine_wait[$past(dec_error_queue)]);

  many_requests_waiting :
  cover property ($countones(quarantine_wait) >= 6);

  // A full log takes no write, so cover the full log itself
  log_full_seen :
  cover property (errlog_count == 5'd16);

  batch_split_at_full_log :
  cover property (log_lost && log_written != 4'd0);

  several_entries_at_once :
  cover property (log_written > 4'd1);

endmodule

bind mtm_integ mtm_integ_sva #(
    .QUEUE_W(QUEUE_W)
) u_mtm_integ_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .dp_rst             (dp_rst),
    .sc_req_valid       ({entry_sc_req_valid, record_sc_req_valid, link_sc_req_valid}),
    .sc_req_ready       ({entry_sc_req_ready, record_sc_req_ready, link_sc_req_ready}),
    .sc_wait            ({entry_wait_reg, record_wait_reg, link_wait_reg}),
    .sc_rsp_valid       ({entry_sc_rsp_valid, record_sc_rsp_valid, link_sc_rsp_valid}),
    .log_lost           (log_lost),
    .log_room           (log_room),
    .log_written        (log_written),
    .ordered_count      (ordered_count_reg),
    .stage_valid        (stage_valid_reg),
    .stage_keep         (stage_keep_reg),
    .stage_entries      ({
      stage_entry_reg[8],
      stage_entry_reg[7],
      stage_entry_reg[6],
      stage_entry_reg[5],
      stage_entry_reg[4],
      stage_entry_reg[3],
      stage_entry_reg[2],
      stage_entry_reg[1],
      stage_entry_reg[0]
    }),
    .known_valid        (known_valid_reg),
    .known_words        (known_words_reg),
    .errlog_count       (errlog_count),
    .errlog_head        (errlog_head),
    .scrub_corrected    (scrub_corrected),
    .scrub_uncorrectable(scrub_uncorrectable),
    .corrected_step     (step_reg[0]),
    .uncorrectable_step (step_reg[1]),
    .audit_done         (audit_done_reg),
    .qr_valid           (qr_valid),
    .qr_ready           (qr_ready),
    .read_error_valid   (read_error_valid),
    .read_error_queue   (read_error_queue),
    .dec_error_valid    (dec_error_valid),
    .dec_error_queue    (dec_error_queue),
    .quarantine_wait    (quarantine_wait_reg)
);
