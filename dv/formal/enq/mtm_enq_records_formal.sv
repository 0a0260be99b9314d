// Record engine proof harness

`include "mtm_defs.vh"

module mtm_enq_records_formal #(
    parameter QUEUE_W   = 2,
    parameter BEAM_W    = 1,
    parameter BUF_W     = 4,
    parameter REC_W     = 3,
    parameter FREE_WAIT = 16
) (
    input wire clk,

    input wire                   offer,
    input wire                   offer_ok,
    input wire [(1<<BEAM_W)-1:0] offer_mask,
    input wire                   eq_ready,
    input wire                   rr_req_valid,
    input wire [      REC_W-1:0] rr_req_record,
    input wire                   decrement,
    input wire                   decrement_from_deq,
    input wire [      BUF_W-1:0] decrement_head,
    input wire                   cr_ready,
    input wire                   rl_ready
);

  localparam CLASS_W = QUEUE_W - BEAM_W;
  localparam NUM_BEAMS = 1 << BEAM_W;
  localparam NUM_HEADS = 1 << BUF_W;
  localparam NUM_RECORDS = 1 << REC_W;

  // Hold reset in the first cycle
  reg rst_n = 1'b0;
  always @(posedge clk) begin
    rst_n <= 1'b1;
  end

  wire                   done_ready;
  wire                   eq_valid;
  wire [      REC_W-1:0] eq_record;
  wire                   dd_ready;
  wire                   qd_ready;
  wire                   cr_valid;
  wire [      BUF_W-1:0] cr_head;

  reg                    done_valid_reg;
  reg                    done_ok_reg;
  reg  [      BUF_W-1:0] done_head_reg;
  reg  [  NUM_BEAMS-1:0] done_mask_reg;
  reg  [      BUF_W-1:0] next_head_reg;

  // Packet state, kept per head buffer, which is unique to each packet here
  reg  [  NUM_HEADS-1:0] sent_reg;
  reg  [  NUM_HEADS-1:0] abandoned_reg;
  reg  [  NUM_HEADS-1:0] freed_reg;
  reg  [  NUM_HEADS-1:0] named_reg;
  reg  [      REC_W-1:0] record_of                                    [0:NUM_HEADS-1];
  reg  [            1:0] queued                                       [0:NUM_HEADS-1];
  reg  [            1:0] left                                         [0:NUM_HEADS-1];
  reg  [NUM_RECORDS-1:0] record_live_reg;
  reg  [      BUF_W-1:0] enqueue_head_reg;

  wire [      REC_W-1:0] decrement_record = record_of[decrement_head];
  wire                   dd_valid = decrement && decrement_from_deq;
  wire                   qd_valid = decrement && !decrement_from_deq;

  mtm_enq_records #(
      .QUEUE_W(QUEUE_W),
      .BEAM_W (BEAM_W),
      .BUF_W  (BUF_W),
      .REC_W  (REC_W)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .time_now({`MTM_TIME_W{1'b0}}),
      .cfg_age_limit({`MTM_TIME_W{1'b0}}),
      .init_done(),
      .fatal(),
      .busy(),
      .done_valid(done_valid_reg),
      .done_ready(done_ready),
      .done_ok(done_ok_reg),
      .done_head(done_head_reg),
      .done_tail(done_head_reg),
      .done_count(`MTM_BUF_COUNT_W'd1),
      .done_length(`MTM_LEN_W'd64),
      .done_copies({
        {(`MTM_REFCNT_W - 2) {1'b0}},
        done_mask_reg[0] && done_mask_reg[1],
        done_mask_reg[0] ^ done_mask_reg[1]
      }),
      .done_mask(done_mask_reg),
      .done_class({CLASS_W{1'b0}}),
      .done_owner({QUEUE_W{1'b0}}),
      .done_color(`MTM_COLOR_GREEN),
      .done_marked(1'b0),
      .eq_room(1'b1),
      .eq_valid(eq_valid),
      .eq_ready(eq_ready),
      .eq_queue(),
      .eq_record(eq_record),
      .eq_length(),
      .rr_req_valid(rr_req_valid),
      .rr_req_ready(),
      .rr_req_record(rr_req_record),
      .rr_rsp_valid(),
      .rr_rsp_head(),
      .rr_rsp_length(),
      .rr_rsp_time(),
      .rr_rsp_aged(),
      .rr_rsp_color(),
      .rr_rsp_error(),
      .dd_valid(dd_valid),
      .dd_ready(dd_ready),
      .dd_record(decrement_record),
      .dd_queue({QUEUE_W{1'b0}}),
      .dd_length({`MTM_LEN_W{1'b0}}),
      .dd_tail(decrement_head),
      .dd_tail_valid(1'b1),
      .dd_poison(1'b0),
      .qd_valid(qd_valid),
      .qd_ready(qd_ready),
      .qd_record(decrement_record),
      .qd_queue({QUEUE_W{1'b0}}),
      .qd_reason(`MTM_DROP_FLUSH),
      .qd_length({`MTM_LEN_W{1'b0}}),
      .cr_valid(cr_valid),
      .cr_ready(cr_ready),
      .cr_head(cr_head),
      .cr_count(),
      .cr_tail(),
      .cr_tail_valid(),
      .rl_valid(),
      .rl_ready(rl_ready),
      .rl_queue(),
      .rl_length(),
      .rl_copy(),
      .rl_entry(),
      .rl_free(),
      .rl_owner(),
      .ev_slot_ok(1'b1),
      .ev_slot_take(),
      .sc_req_valid(1'b0),
      .sc_req_ready(),
      .sc_req_index({REC_W{1'b0}}),
      .sc_rsp_valid(),
      .sc_rsp_single(),
      .sc_rsp_double(),
      .inject_arm(1'b0),
      .inject_double(1'b0),
      .inject_done(),
      .dec_error_valid(),
      .dec_error_record(),
      .dec_error_queue()
  );

  wire done_fire = done_valid_reg && done_ready;
  wire eq_fire = eq_valid && eq_ready;
  wire decrement_fire = (dd_valid && dd_ready) || (qd_valid && qd_ready);
  wire cr_fire = cr_valid && cr_ready;
  wire first_copy = eq_fire && !named_reg[enqueue_head_reg];

  // Offer packets with a fresh head each, one at a time
  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid_reg <= 1'b0;
      next_head_reg  <= {BUF_W{1'b0}};
    end else if (!done_valid_reg || done_fire) begin
      done_valid_reg <= offer && next_head_reg != {BUF_W{1'b1}};
      done_ok_reg    <= offer_ok;
      done_head_reg  <= next_head_reg;
      done_mask_reg  <= offer_mask;
      if (offer && next_head_reg != {BUF_W{1'b1}}) begin
        next_head_reg <= next_head_reg + 1'b1;
      end
    end
  end

  // Follow each packet from its record write to the return of its chain
  integer index;
  always @(posedge clk) begin
    if (!rst_n) begin
      sent_reg        <= {NUM_HEADS{1'b0}};
      abandoned_reg   <= {NUM_HEADS{1'b0}};
      freed_reg       <= {NUM_HEADS{1'b0}};
      named_reg       <= {NUM_HEADS{1'b0}};
      record_live_reg <= {NUM_RECORDS{1'b0}};
      for (index = 0; index < NUM_HEADS; index = index + 1) begin
        queued[index] <= 2'd0;
        left[index]   <= 2'd0;
      end
    end else begin
      if (done_fire && done_ok_reg) begin
        sent_reg[done_head_reg] <= 1'b1;
        left[done_head_reg]     <= done_mask_reg[0] + done_mask_reg[1];
        enqueue_head_reg        <= done_head_reg;
      end
      if (done_fire && !done_ok_reg) begin
        abandoned_reg[done_head_reg] <= 1'b1;
      end
      if (eq_fire) begin
        named_reg[enqueue_head_reg] <= 1'b1;
        record_of[enqueue_head_reg] <= eq_record;
        queued[enqueue_head_reg]    <= queued[enqueue_head_reg] + 2'd1;
        record_live_reg[eq_record]  <= 1'b1;
      end
      if (decrement_fire) begin
        queued[decrement_head] <= queued[decrement_head] - 2'd1;
        left[decrement_head]   <= left[decrement_head] - 2'd1;
        if (left[decrement_head] == 2'd1) begin
          record_live_reg[decrement_record] <= 1'b0;
        end
      end
      if (cr_fire) begin
        freed_reg[cr_head] <= 1'b1;
      end
    end
  end

  // Decrement only copies that are queued, one per copy
  always @(*) begin
    if (decrement) begin
      assume (named_reg[decrement_head] && queued[decrement_head] != 2'd0);
    end
  end

  // Count the cycles a fully released record waits for its chain to go back
  reg [      4:0] wait_reg;
  reg             released_reg;
  reg [BUF_W-1:0] released_head_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      released_reg <= 1'b0;
      wait_reg     <= 5'd0;
    end else if (decrement_fire && left[decrement_head] == 2'd1) begin
      released_reg      <= 1'b1;
      released_head_reg <= decrement_head;
      wait_reg          <= 5'd0;
    end else if (released_reg && cr_fire && cr_head == released_head_reg) begin
      released_reg <= 1'b0;
    end else if (released_reg && cr_ready && rl_ready && wait_reg != 5'h1f) begin
      wait_reg <= wait_reg + 5'd1;
    end
  end

  // Show how far the depth reaches: a record used again, a two-copy packet's chain back,
  // every record live
  reg [NUM_RECORDS-1:0] used_reg;
  reg [  NUM_HEADS-1:0] pair_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      used_reg <= {NUM_RECORDS{1'b0}};
      pair_reg <= {NUM_HEADS{1'b0}};
    end else begin
      if (first_copy) used_reg[eq_record] <= 1'b1;
      if (done_fire && done_ok_reg && done_mask_reg[0] && done_mask_reg[1]) begin
        pair_reg[done_head_reg] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cover (first_copy && used_reg[eq_record]);
      cover (cr_fire && pair_reg[cr_head]);
      cover (&record_live_reg);
    end
  end

  // Check that a record goes back once, after its last decrement, and in time
  always @(posedge clk) begin
    if (rst_n) begin
      if (first_copy) begin
        assert (!record_live_reg[eq_record]);
      end
      if (cr_fire) begin
        assert (!freed_reg[cr_head]);
        assert (abandoned_reg[cr_head] || (sent_reg[cr_head] && named_reg[cr_head] &&
                                           left[cr_head] == 2'd0));
      end
      assert (!released_reg || wait_reg < FREE_WAIT);
    end
  end

endmodule
