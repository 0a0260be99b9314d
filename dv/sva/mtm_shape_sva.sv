// Shaper checker

`include "mtm_defs.vh"

module mtm_shape_sva #(
    parameter QUEUE_W = `MTM_QUEUE_W,
    parameter BEAM_W  = `MTM_BEAM_W,
    parameter SPARE_W = 4
) (
    input wire clk,
    input wire rst_n,
    input wire dp_rst,
    input wire init_done,

    input wire                  dc_valid,
    input wire [   QUEUE_W-1:0] dc_queue,
    input wire [`MTM_LEN_W-1:0] dc_length,
    input wire                  sc_valid,
    input wire [    BEAM_W-1:0] sc_beam,
    input wire [`MTM_LEN_W-1:0] sc_length,
    input wire [`MTM_LEN_W-1:0] sc_sent,
    input wire                  commit_pulse,
    input wire                  shadow_busy,

    input wire [`MTM_CHARGE_FREE_W-1:0] ch_free_count,

    input wire host_req_valid,
    input wire host_req_ready,
    input wire host_rsp_valid,

    input wire [((1<<BEAM_W)*(`MTM_LEN_W+2))-1:0] owed_reg,
    input wire [           `MTM_LEN_W+BEAM_W+1:0] link_owed_reg,
    input wire                                    charge_push,
    input wire                                    charge_space,
    input wire [                             2:0] wait_count_reg,
    input wire                                    charge_pop,

    input wire [          (1<<BEAM_W)-1:0] sh_cir_ok,
    input wire [          (1<<BEAM_W)-1:0] sh_pir_ok,
    input wire [((1<<BEAM_W)*SPARE_W)-1:0] cir_spare_reg,
    input wire [((1<<BEAM_W)*SPARE_W)-1:0] pir_spare_reg,
    input wire [          (1<<BEAM_W)-1:0] changed_reg,

    input wire full_pass,
    input wire full_check,
    input wire pass_over_sweep,
    input wire [((1<<BEAM_W)*(QUEUE_W-BEAM_W))-1:0] tag_reg,
    input wire [                 (1<<QUEUE_W)-1:0] queue_ok_reg,
    input wire [                 (1<<QUEUE_W)-1:0] queue_margin_reg
);

  `include "mtm_sva.vh"

  localparam NUM_BEAMS = 1 << BEAM_W;
  localparam OWED_W = `MTM_LEN_W + 2;
  localparam LINK_OWED_W = `MTM_LEN_W + BEAM_W + 2;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (reset_window);

  // Committed bytes never go below zero: a close or charge never removes more
  // than its beam holds, and the counts never wrap
  genvar beam;
  generate
    for (beam = 0; beam < NUM_BEAMS; beam = beam + 1) begin : g_beam
      wire [OWED_W-1:0] owed = owed_reg[beam*OWED_W+:OWED_W];

      owed_in_range :
      assert property (!owed[OWED_W-1]);

      close_within_owed :
      assert property (sc_valid && sc_beam == beam && !dp_rst |-> owed >= sc_length - sc_sent);

      // A beam's spare bytes count only while its bit is set
      cir_spare_needs_bit :
      assert property (!sh_cir_ok[beam] |-> cir_spare_reg[beam*SPARE_W+:SPARE_W] == '0);

      pir_spare_needs_bit :
      assert property (!sh_pir_ok[beam] |-> pir_spare_reg[beam*SPARE_W+:SPARE_W] == '0);
    end
  endgenerate

  link_owed_in_range :
  assert property (!link_owed_reg[LINK_OWED_W-1]);

  link_close_within_owed :
  assert property (sc_valid && !dp_rst |-> link_owed_reg >= sc_length);

  // The close is a release or sends at most its length
  close_sent_within_length :
  assert property (sc_valid |-> sc_sent <= sc_length);

  // A close with bytes that does not merge finds a free entry, because deq
  // reserved its charge slot before the copy started
  charge_fifo_room :
  assert property (charge_push |-> charge_space);

  // Slots freed before a soft reset are not returned after it
  no_free_after_reset :
  assert property (dp_rst |=> ch_free_count == '0);

  // Every decision finds room in the buffer
  decision_buffer_room :
  assert property (dc_valid && !charge_pop |-> wait_count_reg < 3'd4);

  // Busy protocol: a commit raises busy in the next cycle, and no commit comes
  // while busy
  busy_after_commit :
  assert property (commit_pulse |=> shadow_busy);

  no_commit_while_busy :
  assert property (shadow_busy |-> !commit_pulse);

  no_commit_before_init :
  assert property (!init_done |-> !commit_pulse);

  // Host handshake: one answer for each request taken, none without one
  reg host_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      host_open <= 1'b0;
    end else if (host_req_valid && host_req_ready) begin
      host_open <= 1'b1;
    end else if (host_rsp_valid) begin
      host_open <= 1'b0;
    end
  end

  answer_only_when_open :
  assert property (host_rsp_valid |-> host_open);

  no_take_while_open :
  assert property (host_open && !host_rsp_valid |-> !(host_req_valid && host_req_ready));

  // Decisions keep the contract's spacing of 6 cycles
  decision_spacing :
  assert property (dc_valid |=> !dc_valid [* 5]);

  // Every beam written before a commit is checked with the new bank within two
  // bucket RAM cycles for itself and two for a charge let in after it
  localparam RECHECK_LIMIT = 4 * NUM_BEAMS + 12;

  reg [7:0] since_commit;

  always @(posedge clk) begin
    if (!rst_n || commit_pulse) begin
      since_commit <= 8'd0;
    end else if (since_commit != 8'hFF) begin
      since_commit <= since_commit + 8'd1;
    end
  end

  written_beams_checked :
  assert property (since_commit > RECHECK_LIMIT |-> changed_reg == '0);

  // A full pass ends within the refresh period, however busy the sweep is
  localparam PASS_LIMIT = 1 << 14;

  reg [14:0] pass_cycles;

  always @(posedge clk) begin
    if (!rst_n || !full_pass) begin
      pass_cycles <= 15'd0;
    end else if (pass_cycles != PASS_LIMIT) begin
      pass_cycles <= pass_cycles + 15'd1;
    end
  end

  full_pass_within_period :
  assert property (pass_cycles < PASS_LIMIT);

  // A full pass takes a check slot from a ready sweep at most once in 32
  // cycles, unless it checks the sweep's own queue
  localparam YIELD_GAP = 31;

  reg [4:0] since_taken;

  always @(posedge clk) begin
    if (!rst_n) begin
      since_taken <= YIELD_GAP[4:0];
    end else if (pass_over_sweep) begin
      since_taken <= 5'd0;
    end else if (since_taken != YIELD_GAP[4:0]) begin
      since_taken <= since_taken + 5'd1;
    end
  end

  pass_yields_to_sweep :
  assert property (pass_over_sweep |-> since_taken >= YIELD_GAP[4:0]);

  // A check of a full pass never moves a queue tag
  full_check_keeps_tag :
  assert property (full_check && !dc_valid |=> $stable(tag_reg));

  // A queue's margin is set only with its bit, so a decision that finds the
  // margin keeps the bit
  queue_margin_needs_bit :
  assert property ((queue_margin_reg & ~queue_ok_reg) == '0);

  // A decision on a queue with its margin set keeps its bit, unless a check
  // of the queue in the same cycle reads a new rate of 0
  queue_margin_keeps_bit :
  assert property (dc_valid && queue_margin_reg[dc_queue] && !shadow_busy |=>
                   queue_ok_reg[$past(dc_queue)]);

endmodule

bind mtm_shape mtm_shape_sva #(
    .QUEUE_W(QUEUE_W),
    .BEAM_W (BEAM_W)
) u_shape_sva (
    .*,
    .dc_valid      (dc_valid_reg),
    .dc_queue      (dc_queue_reg),
    .dc_length     (dc_length_reg),
    .sc_valid      (sc_valid_reg),
    .sc_beam       (sc_beam_reg),
    .sc_length     (sc_length_reg),
    .sc_sent       (sc_sent_reg),
    .owed_reg      (u_beams.owed_reg),
    .link_owed_reg (link_owed_reg),
    .charge_push   (u_beams.close_push),
    .charge_space  (u_beams.charge_space),
    .wait_count_reg(u_queues.wait_count_reg),
    .charge_pop    (u_queues.charge_pop),
    .cir_spare_reg (u_beams.cir_spare_reg),
    .pir_spare_reg (u_beams.pir_spare_reg),
    .changed_reg   (u_beams.changed_reg),
    .full_pass     (u_queues.full_reg),
    .full_check    (u_queues.p5_valid_reg && u_queues.p5_full_reg),
    .pass_over_sweep(u_queues.issue_full && u_queues.check_free && u_queues.search_ready &&
                     u_queues.full_index_reg != u_queues.sweep_reg),
    .tag_reg       (u_queues.tag_reg),
    .queue_ok_reg    (u_queues.ok_reg),
    .queue_margin_reg(u_queues.margin_reg)
);
