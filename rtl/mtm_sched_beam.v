// Scheduler beam decisions

`include "mtm_defs.vh"

module mtm_sched_beam #(
    parameter QUEUE_W   = `MTM_QUEUE_W,
    parameter BEAM_W    = `MTM_BEAM_W,
    parameter CLASS_W   = QUEUE_W - BEAM_W,
    parameter LEN_W     = `MTM_LEN_W,
    parameter QUANTUM_W = 16,
    parameter DEFICIT_W = QUANTUM_W + 1
) (
    input wire clk,
    input wire rst_n,
    input wire dp_rst,
    input wire init_done,

    input wire [(1<<BEAM_W)-1:0] xoff,

    input wire [       2*(1<<QUEUE_W)-1:0] count_reg,
    input wire [       2*(1<<QUEUE_W)-1:0] pending_reg,
    input wire [         (1<<QUEUE_W)-1:0] blocked_reg,
    input wire [          (1<<BEAM_W)-1:0] cur_valid_reg,
    input wire [  (1<<BEAM_W)*CLASS_W-1:0] cur_class_reg,
    input wire [    (1<<BEAM_W)*LEN_W-1:0] cur_head_reg,
    input wire [    (1<<BEAM_W)*LEN_W-1:0] cur_next_reg,
    input wire [(1<<BEAM_W)*DEFICIT_W-1:0] spendable_reg,
    input wire [          (1<<BEAM_W)-1:0] parked_reg,
    input wire [          (1<<BEAM_W)-1:0] dirty_reg,

    input wire [(1<<BEAM_W)-1:0] busy,
    input wire                   op_fire,
    input wire [     BEAM_W-1:0] op_beam,
    input wire                   head_written,
    input wire [     BEAM_W-1:0] head_beam,
    input wire                   load_fire,
    input wire [     BEAM_W-1:0] load_beam,
    input wire [      LEN_W-1:0] load_head,
    input wire                   hold,
    input wire                   pop_in_ready,
    input wire                   outstanding_in_ready,

    input wire              miss_fire,
    input wire [BEAM_W-1:0] miss_beam,
    input wire [ LEN_W-1:0] miss_length,
    input wire              ob_valid,
    input wire [BEAM_W-1:0] ob_beam,
    input wire [       4:0] ob_bytes,
    input wire              sc_valid,
    input wire [BEAM_W-1:0] sc_beam,
    input wire [ LEN_W-1:0] sc_length,
    input wire [ LEN_W-1:0] sc_sent,

    output reg  [(1<<BEAM_W)-1:0] xoff_reg,
    output reg                    grant_valid_reg,
    output wire                   commit_fire,
    output reg  [     BEAM_W-1:0] grant_beam_reg,
    output wire [    QUEUE_W-1:0] commit_queue,
    output wire [      LEN_W-1:0] commit_length,
    output wire [      LEN_W-1:0] commit_next,
    output wire [            1:0] commit_count,
    output wire [            1:0] commit_pending,
    output wire                   commit_drr,
    output wire [  DEFICIT_W-1:0] commit_deficit,
    output wire                   commit_mark
);

  localparam NUM_BEAMS = 1 << BEAM_W;
  localparam BYTES_W = 16;
  localparam DECISION_GAP = 4;

  localparam [BYTES_W-1:0] MAX_PKT = `MTM_MAX_PKT;
  localparam [CLASS_W:0] FIRST_DRR_CLASS = 2;

  reg  [NUM_BEAMS*BYTES_W-1:0] unfinished_reg;
  reg  [NUM_BEAMS*BYTES_W-1:0] committed_reg;
  reg  [                  2:0] gap_reg;

  // Find each beam's candidate and eligibility
  wire [        NUM_BEAMS-1:0] shaper_ok = {NUM_BEAMS{1'b1}};
  wire [        NUM_BEAMS-1:0] fits;
  wire [        NUM_BEAMS-1:0] eligible;
  reg  [        NUM_BEAMS-1:0] fits_reg;
  reg  [        NUM_BEAMS-1:0] touched_reg;
  reg  [        NUM_BEAMS-1:0] eligible_reg;

  genvar beam;
  generate
    for (beam = 0; beam < NUM_BEAMS; beam = beam + 1) begin : g_eligible
      wire [BEAM_W-1:0] beam_id = beam;
      wire [QUEUE_W-1:0] cur_queue = {beam_id, cur_class_reg[beam*CLASS_W+:CLASS_W]};
      wire [BYTES_W:0] demand = {1'b0, unfinished_reg[beam*BYTES_W+:BYTES_W]} +
                                {{(BYTES_W + 1 - LEN_W) {1'b0}}, cur_head_reg[beam*LEN_W+:LEN_W]};
      wire candidate = cur_valid_reg[beam] && !dirty_reg[beam] && !parked_reg[beam] &&
                       !busy[beam] && count_reg[cur_queue*2+:2] != 2'd0 &&
                       !blocked_reg[cur_queue];

      assign fits[beam] = demand <= {1'b0, MAX_PKT};
      assign eligible[beam] = candidate && fits_reg[beam] && !touched_reg[beam] &&
                              !xoff_reg[beam] && shaper_ok[beam];
    end
  endgenerate

  // Register the 9,216-byte test and the eligibility that the arbiter sees. A load
  // registers the test of the head it applies. A beam whose head length an event has just
  // written waits one cycle instead, so that its registered test matches the head. A
  // commit is followed by the decision gap, and beats and closes only lower the count,
  // which leaves a registered pass safe.
  wire [BYTES_W:0] load_demand = {1'b0, unfinished_reg[load_beam*BYTES_W+:BYTES_W]} +
                                 {{(BYTES_W + 1 - LEN_W) {1'b0}}, load_head};

  integer beam_index;
  always @(posedge clk) begin
    if (!rst_n || dp_rst) begin
      fits_reg     <= {NUM_BEAMS{1'b0}};
      touched_reg  <= {NUM_BEAMS{1'b0}};
      eligible_reg <= {NUM_BEAMS{1'b0}};
    end else begin
      fits_reg     <= fits;
      eligible_reg <= eligible;
      for (beam_index = 0; beam_index < NUM_BEAMS; beam_index = beam_index + 1) begin
        touched_reg[beam_index] <= head_written && head_beam == beam_index[BEAM_W-1:0];
      end
      if (load_fire) begin
        fits_reg[load_beam] <= load_demand <= {1'b0, MAX_PKT};
      end
    end
  end

  // Register xoff once
  always @(posedge clk) begin
    if (!rst_n) begin
      xoff_reg <= {NUM_BEAMS{1'b0}};
    end else begin
      xoff_reg <= xoff;
    end
  end

  // Grant one eligible beam. The eligibility registered in the grant cycle still holds at
  // the commit unless xoff rose or an engine operation touched the beam in that cycle.
  wire [NUM_BEAMS-1:0] beam_grant;
  reg  [   BEAM_W-1:0] beam_grant_index;
  wire                 grant_take;
  reg                  touch_valid_reg;
  reg  [   BEAM_W-1:0] touch_beam_reg;

  always @(posedge clk) begin
    if (!rst_n || dp_rst) begin
      touch_valid_reg <= 1'b0;
    end else begin
      touch_valid_reg <= op_fire;
    end
    touch_beam_reg <= op_beam;
  end

  assign grant_take = init_done && !grant_valid_reg && gap_reg == DECISION_GAP[2:0] &&
                      (|eligible_reg) && pop_in_ready && outstanding_in_ready && !hold;

  always @(*) begin
    beam_grant_index = {BEAM_W{1'b0}};
    for (beam_index = 0; beam_index < NUM_BEAMS; beam_index = beam_index + 1) begin
      if (beam_grant[beam_index]) beam_grant_index = beam_index[BEAM_W-1:0];
    end
  end

  mtm_sched_arb #(
      .N(NUM_BEAMS)
  ) u_beam_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (eligible_reg),
      .advance(grant_take),
      .grant  (beam_grant)
  );

  // Space decisions
  always @(posedge clk) begin
    if (!rst_n || dp_rst) begin
      grant_valid_reg <= 1'b0;
      grant_beam_reg  <= {BEAM_W{1'b0}};
      gap_reg         <= DECISION_GAP[2:0];
    end else begin
      grant_valid_reg <= grant_take;
      if (grant_take) begin
        grant_beam_reg <= beam_grant_index;
      end
      if (commit_fire) begin
        gap_reg <= 3'd0;
      end else if (gap_reg != DECISION_GAP[2:0]) begin
        gap_reg <= gap_reg + 3'd1;
      end
    end
  end

  // Commit the granted decision. The remaining deficit is compared with the next length,
  // and a turn that cannot go on or a queue left empty marks the beam.
  wire [CLASS_W-1:0] commit_class = cur_class_reg[grant_beam_reg*CLASS_W+:CLASS_W];
  wire [ BEAM_W-1:0] commit_beam = grant_beam_reg;

  assign commit_queue = {commit_beam, commit_class};
  assign commit_length = cur_head_reg[commit_beam*LEN_W+:LEN_W];
  assign commit_next = cur_next_reg[commit_beam*LEN_W+:LEN_W];
  assign commit_count = count_reg[commit_queue*2+:2];
  assign commit_pending = pending_reg[commit_queue*2+:2];
  assign commit_deficit = spendable_reg[commit_beam*DEFICIT_W+:DEFICIT_W] -
                          {{(DEFICIT_W - LEN_W) {1'b0}}, commit_length};
  assign commit_fire = grant_valid_reg && eligible_reg[commit_beam] && !xoff_reg[commit_beam] &&
                       !(touch_valid_reg && touch_beam_reg == commit_beam) && pop_in_ready &&
                       outstanding_in_ready;
  assign commit_drr = {1'b0, commit_class} >= FIRST_DRR_CLASS;

  wire commit_turn_end = commit_count == 2'd2 &&
                         {{(DEFICIT_W - LEN_W) {1'b0}}, commit_next} > commit_deficit;
  wire commit_emptied = commit_count == 2'd1 && commit_pending == 2'd0;

  assign commit_mark = commit_drr && (commit_turn_end || commit_emptied);

  // Register each change of the beam bytes with its beam decoded, which keeps the ports,
  // the commit and the decoders off the adders. The next decision for a beam is 6 cycles
  // away, so the delay never lets a decision see a stale count of its own.
  reg [NUM_BEAMS-1:0] add_select_reg;
  reg [NUM_BEAMS-1:0] miss_select_reg;
  reg [NUM_BEAMS-1:0] beat_select_reg;
  reg [NUM_BEAMS-1:0] close_select_reg;
  reg [    LEN_W-1:0] add_length_reg;
  reg [    LEN_W-1:0] miss_length_reg;
  reg [          4:0] beat_bytes_reg;
  reg [    LEN_W-1:0] close_length_reg;
  reg [    LEN_W-1:0] close_unsent_reg;

  always @(posedge clk) begin
    if (!rst_n || dp_rst) begin
      add_select_reg   <= {NUM_BEAMS{1'b0}};
      miss_select_reg  <= {NUM_BEAMS{1'b0}};
      beat_select_reg  <= {NUM_BEAMS{1'b0}};
      close_select_reg <= {NUM_BEAMS{1'b0}};
    end else begin
      for (beam_index = 0; beam_index < NUM_BEAMS; beam_index = beam_index + 1) begin
        add_select_reg[beam_index]   <= commit_fire && commit_beam == beam_index[BEAM_W-1:0];
        miss_select_reg[beam_index]  <= miss_fire && miss_beam == beam_index[BEAM_W-1:0];
        beat_select_reg[beam_index]  <= ob_valid && ob_beam == beam_index[BEAM_W-1:0];
        close_select_reg[beam_index] <= sc_valid && sc_beam == beam_index[BEAM_W-1:0];
      end
    end
    add_length_reg   <= commit_length;
    miss_length_reg  <= miss_length;
    beat_bytes_reg   <= ob_bytes;
    close_length_reg <= sc_length;
    close_unsent_reg <= sc_length - sc_sent;
  end

  generate
    for (beam = 0; beam < NUM_BEAMS; beam = beam + 1) begin : g_bytes
      wire [BYTES_W-1:0] add = add_select_reg[beam] ?
                               {{(BYTES_W - LEN_W) {1'b0}}, add_length_reg} : {BYTES_W{1'b0}};
      wire [BYTES_W-1:0] miss = miss_select_reg[beam] ?
                                {{(BYTES_W - LEN_W) {1'b0}}, miss_length_reg} : {BYTES_W{1'b0}};
      wire [BYTES_W-1:0] beat = beat_select_reg[beam] ?
                                {{(BYTES_W - 5) {1'b0}}, beat_bytes_reg} : {BYTES_W{1'b0}};
      wire [BYTES_W-1:0] closed = close_select_reg[beam] ?
                                  {{(BYTES_W - LEN_W) {1'b0}}, close_length_reg} : {BYTES_W{1'b0}};
      wire [BYTES_W-1:0] unsent = close_select_reg[beam] ?
                                  {{(BYTES_W - LEN_W) {1'b0}}, close_unsent_reg} : {BYTES_W{1'b0}};

      always @(posedge clk) begin
        if (!rst_n || dp_rst) begin
          unfinished_reg[beam*BYTES_W+:BYTES_W] <= {BYTES_W{1'b0}};
          committed_reg[beam*BYTES_W+:BYTES_W]  <= {BYTES_W{1'b0}};
        end else begin
          unfinished_reg[beam*BYTES_W+:BYTES_W] <= unfinished_reg[beam*BYTES_W+:BYTES_W] + add -
                                                   (miss + beat + unsent);
          committed_reg[beam*BYTES_W+:BYTES_W] <= committed_reg[beam*BYTES_W+:BYTES_W] + add -
                                                  (miss + closed);
        end
      end
    end
  endgenerate

endmodule
