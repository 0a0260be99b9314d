// Record release checker

module mtm_enq_formal_sva #(
    parameter BEAM_W = 5,
    parameter BUF_W  = 15,
    parameter REC_W  = 14
) (
    input wire             clk,
    input wire             rst_n,
    input wire             done_valid,
    input wire             done_ready,
    input wire             done_ok,
    input wire [BUF_W-1:0] done_head,
    input wire [      5:0] done_copies,
    input wire             eq_valid,
    input wire             eq_ready,
    input wire [REC_W-1:0] eq_record,
    input wire             dd_valid,
    input wire             dd_ready,
    input wire [REC_W-1:0] dd_record,
    input wire             dd_poison,
    input wire             qd_valid,
    input wire             qd_ready,
    input wire [REC_W-1:0] qd_record,
    input wire             cr_valid,
    input wire             cr_ready,
    input wire [BUF_W-1:0] cr_head
);

  `include "mtm_sva.vh"

  localparam NUM_RECORDS = 1 << REC_W;

  wire done_fire = done_valid && done_ready;
  wire eq_fire = eq_valid && eq_ready;
  wire dd_fire = dd_valid && dd_ready;
  wire qd_fire = qd_valid && qd_ready;
  wire cr_fire = cr_valid && cr_ready;
  wire [REC_W-1:0] decrement_record = dd_fire ? dd_record : qd_record;

  // Follow every record from its first enqueue command to its last decrement, and every
  // chain that must come back on cr_*
  bit live[NUM_RECORDS];
  bit poisoned[NUM_RECORDS];
  int left[NUM_RECORDS];
  reg [BUF_W-1:0] head[NUM_RECORDS];
  int owed[bit [BUF_W-1:0]];
  reg packet_open_reg;
  int packet_copies;
  reg [BUF_W-1:0] packet_head;
  longint records_freed = 0;

  // Judge each event before the tables change, and check the verdict a cycle later
  reg reuse_seen_reg;
  reg reuse_ok_reg;
  reg decrement_seen_reg;
  reg decrement_ok_reg;
  reg return_seen_reg;
  reg return_ok_reg;

  always @(posedge clk) begin
    reuse_seen_reg     <= eq_fire && !packet_open_reg;
    reuse_ok_reg       <= !live[eq_record];
    decrement_seen_reg <= dd_fire || qd_fire;
    decrement_ok_reg   <= live[decrement_record] && left[decrement_record] > 0;
    return_seen_reg    <= cr_fire;
    return_ok_reg      <= owed.exists(cr_head) && owed[cr_head] > 0;

    if (!rst_n) begin
      for (int record = 0; record < NUM_RECORDS; record++) begin
        live[record]     = 1'b0;
        poisoned[record] = 1'b0;
      end
      owed.delete();
      packet_open_reg <= 1'b0;
    end else begin
      if (cr_fire && owed.exists(cr_head)) begin
        owed[cr_head]--;
        if (owed[cr_head] == 0) owed.delete(cr_head);
      end

      // Count the copies of the packet whose record was written
      if (done_fire && done_ok) begin
        packet_copies = int'(done_copies);
        packet_head   = done_head;
      end
      if (done_fire && !done_ok) begin
        owed[done_head]++;
      end
      if (eq_fire && !packet_open_reg) begin
        live[eq_record]     = 1'b1;
        poisoned[eq_record] = 1'b0;
        left[eq_record]     = packet_copies;
        head[eq_record]     = packet_head;
      end
      if (eq_fire) begin
        packet_open_reg <= 1'b1;
      end
      if (done_fire && done_ok) begin
        packet_open_reg <= 1'b0;
      end

      // Free a record at its last decrement, unless a reader poisoned it
      if ((dd_fire || qd_fire) && live[decrement_record] && left[decrement_record] > 0) begin
        if (dd_fire && dd_poison) poisoned[decrement_record] = 1'b1;
        left[decrement_record]--;
        if (left[decrement_record] == 0 && !poisoned[decrement_record]) begin
          live[decrement_record] = 1'b0;
          owed[head[decrement_record]]++;
          records_freed++;
        end
      end
    end
  end

  // Check that no record is handed out again before its last decrement, no record is
  // decremented past zero, and every chain returned belongs to a freed record or an
  // abandoned packet and comes back once
  record_not_reused_early :
  assert property (@(posedge clk) disable iff (reset_window) reuse_seen_reg |-> reuse_ok_reg);

  decrement_of_live_record :
  assert property (@(posedge clk) disable iff (reset_window)
      decrement_seen_reg |-> decrement_ok_reg);

  chain_returned_once :
  assert property (@(posedge clk) disable iff (reset_window) return_seen_reg |-> return_ok_reg);

  final
    $display(
        "mtm_enq_formal_sva: %0d records freed, %0d chains still owed", records_freed, owed.num()
    );

endmodule

bind mtm_enq_records mtm_enq_formal_sva #(
    .BEAM_W(BEAM_W),
    .BUF_W (BUF_W),
    .REC_W (REC_W)
) u_mtm_enq_formal_sva (.*);
