// Malaga-TM shaper queue engine

`include "mtm_defs.vh"

module mtm_shape_queues #(
    parameter QUEUE_W = `MTM_QUEUE_W,
    parameter BEAM_W  = `MTM_BEAM_W,
    parameter TIME_W  = 16
) (
    input  wire clk,
    input  wire rst_n,
    input  wire dp_rst,
    output wire init_done,

    input wire [TIME_W-1:0] time_now,
    input wire [TIME_W-1:0] commit_time,
    input wire              bank,
    input wire              commit_pulse,
    input wire              commit_recent,
    input wire              shadow_locked,

    input wire                  dc_valid,
    input wire [   QUEUE_W-1:0] dc_queue,
    input wire [`MTM_LEN_W-1:0] dc_length,

    input  wire                    host_valid,
    output wire                    host_ready,
    input  wire [             1:0] host_kind,
    input  wire                    host_field,
    input  wire [     QUEUE_W-1:0] host_queue,
    input  wire [ `MTM_RATE_W-1:0] host_value,
    output wire                    host_done,
    output wire                    host_busy,
    output wire [`MTM_TOKEN_W-1:0] host_data,

    output wire [(1<<QUEUE_W)-1:0] queue_ok,
    output wire                    sync_busy
);

  localparam NUM_QUEUES = 1 << QUEUE_W;
  localparam LEN_W = `MTM_LEN_W;
  localparam TOKEN_W = `MTM_TOKEN_W;
  localparam RATE_W = `MTM_RATE_W;
  localparam DEPTH_W = `MTM_DEPTH_W;
  localparam FRAC = `MTM_RATE_FRAC;
  localparam INT_W = TOKEN_W - FRAC;
  localparam CLASS_W = QUEUE_W - BEAM_W;
  localparam NUM_BEAMS = 1 << BEAM_W;

  // Spare bytes are kept in units of 64 bytes up to 16,320 bytes
  localparam SPARE_W = 8;
  localparam SPARE_SHIFT = 6;
  localparam [SPARE_W-1:0] SPARE_MAX = {SPARE_W{1'b1}};

  // Bucket word: tokens, refill time, epoch
  localparam BUCKET_W = TOKEN_W + TIME_W + 1;
  localparam EPOCH_BIT = TOKEN_W + TIME_W;

  // Parameter word: one half per bank, each rate and depth
  localparam HALF_W = RATE_W + DEPTH_W;
  localparam PARAM_W = 2 * HALF_W;

  // Reset values
  localparam [RATE_W-1:0] RESET_RATE = {RATE_W{1'b1}};
  localparam [DEPTH_W-1:0] RESET_DEPTH = 24'd16384;
  localparam [TOKEN_W-1:0] RESET_TOKENS = {
    {(TOKEN_W - DEPTH_W - FRAC) {1'b0}}, RESET_DEPTH, {FRAC{1'b0}}
  };
  localparam [HALF_W-1:0] RESET_HALF = {RESET_DEPTH, RESET_RATE};

  // Operations
  localparam KIND_W = 2;
  localparam [KIND_W-1:0] OP_EVAL = 2'd0;
  localparam [KIND_W-1:0] OP_CHARGE = 2'd1;
  localparam [KIND_W-1:0] OP_TOKENS = 2'd2;

  localparam [1:0] HOST_TOKENS = 2'd0;
  localparam [1:0] HOST_READ = 2'd1;
  localparam [1:0] HOST_WRITE = 2'd2;

  localparam [TIME_W-1:0] STAGE_TIME = 4;
  localparam REFRESH_W = TIME_W - 2;

  integer queue;
  integer beam;

  // Initialization
  reg init_active_reg;
  reg [QUEUE_W-1:0] init_index_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_active_reg <= 1'b1;
      init_index_reg  <= {QUEUE_W{1'b0}};
    end else if (init_active_reg) begin
      init_index_reg <= init_index_reg + 1'b1;
      if (&init_index_reg) begin
        init_active_reg <= 1'b0;
      end
    end
  end

  assign init_done = !init_active_reg;

  // Decisions waiting for their charge, oldest in slot 0. Any slot whose queue
  // is free may go first, because a charge that meets a bucket of the old epoch
  // waits for its bucket's write, which a commit makes common. Slots close up
  // behind the one taken.
  localparam SLOTS = 4;
  localparam SLOT_W = 2;

  reg [2:0] wait_count_reg;
  reg [QUEUE_W-1:0] wait_queue_reg[0:SLOTS-1];
  reg [LEN_W-1:0] wait_length_reg[0:SLOTS-1];
  wire charge_pop;
  reg [SLOT_W-1:0] p1_slot_reg;
  wire [2:0] wait_left = wait_count_reg - {2'b00, charge_pop};
  integer slot;

  always @(posedge clk) begin
    if (!rst_n || dp_rst) begin
      wait_count_reg <= 3'd0;
    end else begin
      wait_count_reg <= wait_left + {2'b00, dc_valid};
    end
  end

  genvar entry;
  generate
    for (entry = 0; entry < SLOTS; entry = entry + 1) begin : g_slot
      wire take = dc_valid && wait_left == entry;

      if (entry < SLOTS - 1) begin : g_shift
        always @(posedge clk) begin
          if (take) begin
            wait_queue_reg[entry]  <= dc_queue;
            wait_length_reg[entry] <= dc_length;
          end else if (charge_pop && entry >= p1_slot_reg) begin
            wait_queue_reg[entry]  <= wait_queue_reg[entry+1];
            wait_length_reg[entry] <= wait_length_reg[entry+1];
          end
        end
      end else begin : g_last
        always @(posedge clk) begin
          if (take) begin
            wait_queue_reg[entry]  <= dc_queue;
            wait_length_reg[entry] <= dc_length;
          end
        end
      end
    end
  endgenerate

  // Pipeline stages 1 to 4
  reg p1_valid_reg;
  reg [KIND_W-1:0] p1_kind_reg;
  reg [QUEUE_W-1:0] p1_queue_reg;
  reg p1_sync_reg;
  reg p1_last_reg;
  reg p1_full_reg;
  reg p1_charge_reg;
  reg p2_valid_reg;
  reg [QUEUE_W-1:0] p2_queue_reg;
  reg p2_last_reg;
  reg p2_full_reg;
  reg p2_write_reg;
  wire refill_stale;
  reg p2_cross_reg;
  reg p2_epoch_reg;
  reg [LEN_W-1:0] p2_charge_reg;
  reg p2_rate_ok_reg;
  reg p3_valid_reg;
  reg [QUEUE_W-1:0] p3_queue_reg;
  reg p3_last_reg;
  reg p3_full_reg;
  reg p3_write_reg;
  reg p3_cross_reg;
  reg p3_epoch_reg;
  reg [LEN_W-1:0] p3_charge_reg;
  reg p3_rate_ok_reg;
  reg p4_valid_reg;
  reg [QUEUE_W-1:0] p4_queue_reg;
  reg p4_last_reg;
  reg p4_full_reg;
  reg p4_write_reg;
  reg p4_cross_reg;
  reg p4_epoch_reg;
  reg p4_rate_ok_reg;
  reg p5_valid_reg;
  reg [QUEUE_W-1:0] p5_queue_reg;
  reg p5_last_reg;
  reg p5_full_reg;
  reg p5_write_reg;
  reg p5_cross_reg;
  reg p5_epoch_reg;
  reg p5_rate_ok_reg;

  // Beams with a queue written since the last commit, and before it
  reg [NUM_BEAMS-1:0] written_reg;
  reg [NUM_BEAMS-1:0] changed_reg;

  // Eligibility and margins, and the spare bytes of one queue of each beam
  reg [NUM_QUEUES-1:0] ok_reg;
  reg [NUM_QUEUES-1:0] margin_reg;
  reg [NUM_BEAMS*CLASS_W-1:0] tag_reg;
  reg [NUM_BEAMS*SPARE_W-1:0] spare_reg;

  // Sweep of the waiting queues, and full passes for a commit or a refresh
  localparam FULL_WAIT_W = 5;
  reg [QUEUE_W-1:0] sweep_reg;
  reg sweep_found_reg;
  reg [QUEUE_W-1:0] full_index_reg;
  reg full_reg;
  reg [FULL_WAIT_W-1:0] full_wait_reg;
  reg sync_reg;
  reg sync_tail_reg;

  // Find the candidates of the issue among the operations in flight: the
  // waiting decisions, the sweep and the full pass
  localparam FULL = SLOTS + 1;

  wire [QUEUE_W-1:0] candidate[0:FULL];
  wire [FULL:0] candidate_busy;

  genvar index;
  generate
    for (index = 0; index < SLOTS; index = index + 1) begin : g_candidate
      assign candidate[index] = wait_queue_reg[index];
    end
  endgenerate

  assign candidate[SLOTS] = sweep_reg;
  assign candidate[FULL]  = full_index_reg;

  generate
    for (index = 0; index <= FULL; index = index + 1) begin : g_busy
      assign candidate_busy[index] =
          (p1_valid_reg && p1_kind_reg != OP_TOKENS && p1_queue_reg == candidate[index]) ||
          (p2_valid_reg && p2_queue_reg == candidate[index]) ||
          (p3_valid_reg && p3_queue_reg == candidate[index]) ||
          (p4_valid_reg && p4_queue_reg == candidate[index]) ||
          (p5_valid_reg && p5_queue_reg == candidate[index]);
    end
  endgenerate

  // Issue one operation a cycle: charge, host, then sweep. The sweep waits while
  // a charge can issue, because its writes would keep the charges out. Nothing
  // issues while stage 5 writes the bucket RAM or stage 1 copies a parameter word.
  wire port_free = init_done && !(p5_valid_reg && p5_write_reg) && !(p1_valid_reg && p1_sync_reg);
  wire host_locked = shadow_locked || commit_pulse;
  wire host_param = host_kind != HOST_TOKENS;
  wire host_refused = host_param && host_locked;

  // Take the oldest waiting decision whose queue is free. An older decision of
  // the same queue is free too, so the charges of one queue keep their order.
  reg charge_found;
  reg [SLOT_W-1:0] charge_slot;

  always @(*) begin
    charge_found = 1'b0;
    charge_slot  = {SLOT_W{1'b0}};
    for (slot = SLOTS - 1; slot >= 0; slot = slot - 1) begin
      if (slot < wait_count_reg && !candidate_busy[slot]) begin
        charge_found = 1'b1;
        charge_slot  = slot[SLOT_W-1:0];
      end
    end
  end

  // Let a check go while every waiting charge is held by its own queue in
  // stages 1 to 5, since a queue decided every 6 cycles with one decision
  // behind would otherwise keep every check out. Its write then comes after
  // the charge can issue. A charge behind an operation of its queue in stage
  // 1 keeps that cycle closed, because the check would write in the first
  // cycle in which the charge can issue. The charge in stage 1 itself leaves
  // the buffer, unless its bucket is of the old epoch and changed parameters.
  // A refresh pass takes these slots only in the second half of the period,
  // because its writes there made a waiting queue's grant a few cycles later.
  wire [SLOTS-1:0] slot_in_p1;

  generate
    for (index = 0; index < SLOTS; index = index + 1) begin : g_in_p1
      assign slot_in_p1[index] = index < wait_count_reg && p1_valid_reg &&
          p1_kind_reg != OP_TOKENS && p1_queue_reg == wait_queue_reg[index] &&
          !(p1_charge_reg && p1_slot_reg == index);
    end
  endgenerate

  wire issue_charge = port_free && charge_found;
  wire issue_host = port_free && !issue_charge && host_valid;
  wire charges_idle = wait_count_reg == 3'd0;
  wire charges_held = !charge_found && slot_in_p1 == {SLOTS{1'b0}};
  wire check_free = port_free && !host_valid && charges_held;
  wire full_free = check_free && (charges_idle || sync_reg || time_now[REFRESH_W-1]);

  // Share the check slots between the sweep and a full pass. A full pass takes
  // the slots that the sweep leaves, and goes ahead of the sweep only once 31
  // cycles have gone by since its last visit. The sweep then loses at most one
  // check in 32 cycles to either pass, however many queues and charges wait,
  // and a pass still ends within the refresh period at 16 Mpps. A full pass
  // that reaches the sweep's own queue checks it for both.
  wire search_ready = sweep_found_reg && !candidate_busy[SLOTS];
  wire full_ready = full_reg && !candidate_busy[FULL];
  wire full_due = &full_wait_reg;
  wire full_first = full_due || full_index_reg == sweep_reg;
  wire issue_full = full_free && full_ready && (full_first || !search_ready);
  wire issue_search = check_free && search_ready && !issue_full;
  wire issue_sweep = issue_full || issue_search;

  // Count a charge of the pass's queue as the pass's visit, because a queue
  // decided every 6 cycles has its charge in stages 1 to 4 in every check slot
  // and would hold the pass. The charge reads and writes back the bucket and
  // reads the parameter word, as a check does.
  wire full_charge = issue_charge && full_reg && wait_queue_reg[charge_slot] == full_index_reg;
  wire full_visit = issue_full || full_charge;
  wire issue_bucket = issue_charge || issue_sweep || (issue_host && host_kind == HOST_TOKENS);

  reg [QUEUE_W-1:0] issue_queue;
  reg [KIND_W-1:0] issue_kind;

  always @(*) begin
    if (issue_charge) begin
      issue_queue = wait_queue_reg[charge_slot];
      issue_kind  = OP_CHARGE;
    end else if (issue_host) begin
      issue_queue = host_queue;
      issue_kind  = OP_TOKENS;
    end else if (issue_full) begin
      issue_queue = full_index_reg;
      issue_kind  = OP_EVAL;
    end else begin
      issue_queue = sweep_reg;
      issue_kind  = OP_EVAL;
    end
  end

  assign host_ready = issue_host;

  // Bucket RAM
  wire [BUCKET_W-1:0] bucket_rdata;
  wire signed [TOKEN_W-1:0] tokens_next;
  wire [TIME_W-1:0] write_stamp = p5_cross_reg ? commit_time : time_now - STAGE_TIME;
  wire bucket_write = init_active_reg || (p5_valid_reg && p5_write_reg);
  wire [QUEUE_W-1:0] bucket_queue = init_active_reg ? init_index_reg :
      bucket_write ? p5_queue_reg : issue_queue;
  wire [BUCKET_W-1:0] bucket_wdata = init_active_reg ? {1'b0, {TIME_W{1'b0}}, RESET_TOKENS} :
      {p5_epoch_reg, write_stamp, tokens_next};

  mtm_ram_sp #(
      .DEPTH         (NUM_QUEUES),
      .WIDTH         (BUCKET_W),
      .PARTIAL_WRITES(0)
  ) u_buckets (
      .clk  (clk),
      .en   (bucket_write || issue_bucket),
      .we   (bucket_write),
      .addr (bucket_queue),
      .wdata(bucket_wdata),
      .wmask({BUCKET_W{1'b1}}),
      .rdata(bucket_rdata)
  );

  // Parameter RAM
  wire [PARAM_W-1:0] param_rdata;
  wire [HALF_W-1:0] half0 = param_rdata[HALF_W-1:0];
  wire [HALF_W-1:0] half1 = param_rdata[PARAM_W-1:HALF_W];
  wire [HALF_W-1:0] active_half = bank ? half1 : half0;
  wire copy_write = p1_valid_reg && p1_sync_reg;
  wire host_write = issue_host && host_kind == HOST_WRITE && !host_refused;
  wire param_write = init_active_reg || copy_write || host_write;
  wire [QUEUE_W-1:0] param_queue = init_active_reg ? init_index_reg :
      copy_write ? p1_queue_reg : issue_queue;
  wire [HALF_W-1:0] host_field_mask = host_field ? {{RATE_W{1'b1}}, {DEPTH_W{1'b0}}} :
      {{DEPTH_W{1'b0}}, {RATE_W{1'b1}}};
  wire [HALF_W-1:0] host_field_data = {host_value, host_value};
  reg [PARAM_W-1:0] param_wdata;
  reg [PARAM_W-1:0] param_wmask;

  always @(*) begin
    if (init_active_reg) begin
      param_wdata = {RESET_HALF, RESET_HALF};
      param_wmask = {PARAM_W{1'b1}};
    end else if (copy_write) begin
      param_wdata = {active_half, active_half};
      param_wmask = bank ? {{HALF_W{1'b0}}, {HALF_W{1'b1}}} : {{HALF_W{1'b1}}, {HALF_W{1'b0}}};
    end else begin
      param_wdata = {host_field_data, host_field_data};
      param_wmask = bank ? {{HALF_W{1'b0}}, host_field_mask} : {host_field_mask, {HALF_W{1'b0}}};
    end
  end

  mtm_ram_sp #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(PARAM_W)
  ) u_params (
      .clk  (clk),
      .en   (param_write || issue_bucket || (issue_host && host_kind == HOST_READ)),
      .we   (param_write),
      .addr (param_queue),
      .wdata(param_wdata),
      .wmask(param_wmask),
      .rdata(param_rdata)
  );

  // Stage 1: the words arrive, as in the beam engine
  wire word_epoch = bucket_rdata[EPOCH_BIT];
  wire [TIME_W-1:0] word_stamp = bucket_rdata[EPOCH_BIT-1:TOKEN_W];
  wire [HALF_W-1:0] refill_half = word_epoch ? half1 : half0;
  wire crossing = word_epoch != bank;
  wire p1_bucket_op = p1_valid_reg && p1_kind_reg != OP_TOKENS;

  // Refill a bucket of the old epoch up to now and charge it at once when its
  // beam had no queue written before the commit, because both banks then hold
  // the same rate and depth. Only the epoch changes in its write.
  wire p1_same = !changed_reg[p1_queue_reg[QUEUE_W-1:CLASS_W]];
  wire refill_cross = crossing && !p1_same;
  wire p1_charge_now = p1_valid_reg && p1_charge_reg && !refill_cross;

  assign charge_pop = p1_charge_now;

  always @(posedge clk) begin
    if (!rst_n) begin
      p1_valid_reg <= 1'b0;
      p2_valid_reg <= 1'b0;
      p3_valid_reg <= 1'b0;
      p4_valid_reg <= 1'b0;
      p5_valid_reg <= 1'b0;
    end else begin
      p1_valid_reg <= issue_bucket;
      p2_valid_reg <= p1_bucket_op;
      p3_valid_reg <= p2_valid_reg;
      p4_valid_reg <= p3_valid_reg;
      p5_valid_reg <= p4_valid_reg;
    end
  end

  // Mark the checks of a full pass, which leave the spare bytes alone
  always @(posedge clk) begin
    if (!rst_n) begin
      p1_full_reg <= 1'b0;
      p2_full_reg <= 1'b0;
      p3_full_reg <= 1'b0;
      p4_full_reg <= 1'b0;
      p5_full_reg <= 1'b0;
    end else begin
      p1_full_reg <= issue_full;
      p2_full_reg <= p1_full_reg;
      p3_full_reg <= p2_full_reg;
      p4_full_reg <= p3_full_reg;
      p5_full_reg <= p4_full_reg;
    end
  end

  // Drop the charges in flight at a soft reset
  reg p2_charge_op_reg;
  reg p3_charge_op_reg;
  reg p4_charge_op_reg;

  always @(posedge clk) begin
    if (!rst_n || dp_rst) begin
      p1_charge_reg    <= 1'b0;
      p2_charge_op_reg <= 1'b0;
      p3_charge_op_reg <= 1'b0;
      p4_charge_op_reg <= 1'b0;
    end else begin
      p1_charge_reg    <= issue_charge;
      p2_charge_op_reg <= p1_charge_reg;
      p3_charge_op_reg <= p2_charge_op_reg;
      p4_charge_op_reg <= p3_charge_op_reg;
    end
  end

  wire dc_at_p5 = dc_valid && p5_valid_reg && dc_queue == p5_queue_reg;

  always @(posedge clk) begin
    p1_kind_reg <= issue_kind;
    p1_slot_reg <= charge_slot - {{(SLOT_W - 1) {1'b0}}, charge_pop && p1_slot_reg < charge_slot};
    p1_queue_reg <= issue_queue;
    p1_sync_reg <= full_visit && sync_reg && changed_reg[full_index_reg[QUEUE_W-1:CLASS_W]];
    p1_last_reg <= full_visit && (&full_index_reg);
    p2_queue_reg <= p1_queue_reg;
    p2_last_reg <= p1_last_reg;
    p2_write_reg <= (p1_kind_reg == OP_CHARGE) || refill_cross || (crossing && p1_full_reg);
    p2_cross_reg <= refill_cross;
    p2_epoch_reg <= crossing ? bank : word_epoch;
    p2_charge_reg <= p1_charge_now ? wait_length_reg[p1_slot_reg] : {LEN_W{1'b0}};
    p2_rate_ok_reg <= active_half[RATE_W-1:0] != {RATE_W{1'b0}};
    p3_queue_reg <= p2_queue_reg;
    p4_queue_reg <= p3_queue_reg;
    p3_last_reg <= p2_last_reg;
    p4_last_reg <= p3_last_reg;
    p3_write_reg <= p2_write_reg || refill_stale;
    p4_write_reg <= p3_write_reg;
    p3_cross_reg <= p2_cross_reg;
    p4_cross_reg <= p3_cross_reg;
    p3_epoch_reg <= p2_epoch_reg;
    p4_epoch_reg <= p3_epoch_reg;
    p3_charge_reg <= p2_charge_reg;
    p3_rate_ok_reg <= p2_rate_ok_reg;
    p4_rate_ok_reg <= p3_rate_ok_reg;
    p5_queue_reg <= p4_queue_reg;
    p5_last_reg <= p4_last_reg;
    p5_write_reg <= p4_write_reg;
    p5_cross_reg <= p4_cross_reg;
    p5_epoch_reg <= p4_epoch_reg;
    p5_rate_ok_reg <= p4_rate_ok_reg;
  end

  // Cap a crossing bucket at the smaller depth, because the new depth holds
  // from the commit cycle on
  wire [DEPTH_W-1:0] old_depth = refill_half[HALF_W-1:RATE_W];
  wire [DEPTH_W-1:0] new_depth = active_half[HALF_W-1:RATE_W];
  wire [DEPTH_W-1:0] depth = (crossing && new_depth < old_depth) ? new_depth : old_depth;

  // Refill and charge
  mtm_shape_refill #(
      .TIME_W  (TIME_W),
      .CHARGE_W(LEN_W)
  ) u_refill (
      .clk           (clk),
      .in_tokens     (bucket_rdata[TOKEN_W-1:0]),
      .in_time_now   (time_now),
      .in_commit_time(commit_time),
      .in_stamp      (word_stamp),
      .in_crossing   (refill_cross),
      .in_rate       (refill_half[RATE_W-1:0]),
      .in_depth      (depth),
      .charge        (p3_charge_reg),
      .floor_enable  (1'b0),
      .out_tokens    (tokens_next),
      .stale         (refill_stale)
  );

  // Track the beams with a queue whose shadow parameters were written since the
  // last commit. A commit takes the margins and spare bytes of those beams'
  // queues away, and leaves the others, whose parameters did not change.
  always @(posedge clk) begin
    if (!rst_n) begin
      written_reg <= {NUM_BEAMS{1'b0}};
      changed_reg <= {NUM_BEAMS{1'b0}};
    end else if (commit_pulse) begin
      written_reg <= {NUM_BEAMS{1'b0}};
      changed_reg <= written_reg;
    end else if (host_write) begin
      written_reg[host_queue[QUEUE_W-1:CLASS_W]] <= 1'b1;
    end
  end

  // Stage 5 holds operations that read the parameters before the commit
  wire [BEAM_W-1:0] p5_beam = p5_queue_reg[QUEUE_W-1:CLASS_W];
  wire p5_changed = commit_pulse ? written_reg[p5_beam] : changed_reg[p5_beam];
  wire p5_before_commit = commit_recent && p5_changed;

  // Round the spare bytes down and the decided lengths up, so that a bit
  // computed from them is never early
  wire [SPARE_W:0] dc_units = {{(SPARE_W + SPARE_SHIFT + 1 - LEN_W) {1'b0}}, dc_length[LEN_W-1:SPARE_SHIFT]} +
      {{SPARE_W{1'b0}}, |dc_length[SPARE_SHIFT-1:0]};

  // Stage 4: add up the decisions on the queue whose charges still wait,
  // with a decision of this cycle. No charge of the queue issues while its
  // operation is in flight, so the sum still holds in stage 5.
  localparam PENDING_W = SPARE_W + 2;

  reg [PENDING_W-1:0] slot_units;
  reg [PENDING_W-1:0] p5_pending_reg;

  always @(*) begin
    slot_units = {PENDING_W{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (slot < wait_count_reg && wait_queue_reg[slot] == p4_queue_reg) begin
        slot_units = slot_units +
            {{(PENDING_W + SPARE_SHIFT - LEN_W) {1'b0}}, wait_length_reg[slot][LEN_W-1:SPARE_SHIFT]} +
            {{(PENDING_W - 1) {1'b0}}, |wait_length_reg[slot][SPARE_SHIFT-1:0]};
      end
    end
  end

  wire dc_at_p4 = dc_valid && p4_valid_reg && dc_queue == p4_queue_reg;

  always @(posedge clk) begin
    p5_pending_reg <= slot_units + (dc_at_p4 ? {1'b0, dc_units} : {PENDING_W{1'b0}});
  end

  // Stage 5: take the waiting decisions and a decision of this cycle off the
  // bucket, in units of 64 bytes, with one carry-save stage
  localparam LEFT_W = INT_W - SPARE_SHIFT + 1;

  wire signed [INT_W-1:0] whole = tokens_next[TOKEN_W-1:FRAC];
  wire [LEFT_W-1:0] whole_units = {whole[INT_W-1], whole[INT_W-1:SPARE_SHIFT]};
  wire [LEFT_W-1:0] pending_not = ~{{(LEFT_W - PENDING_W) {1'b0}}, p5_pending_reg};
  wire [LEFT_W-1:0] late_not = ~{{(LEFT_W - SPARE_W - 1) {1'b0}}, dc_at_p5 ? dc_units : {(SPARE_W + 1) {1'b0}}};
  wire [LEFT_W-1:0] left_save = whole_units ^ pending_not ^ late_not;
  wire [LEFT_W-1:0] left_carry = (whole_units & pending_not) | (whole_units & late_not) |
      (pending_not & late_not);
  wire [LEFT_W-1:0] left_units;
  wire unused_ok = &{1'b0, left_carry[LEFT_W-1], whole[SPARE_SHIFT-1:0]};

  mtm_shape_add #(
      .W(LEFT_W)
  ) u_left (
      .a       (left_save),
      .b       ({left_carry[LEFT_W-2:0], 1'b1}),
      .carry_in(1'b1),
      .sum     (left_units)
  );

  localparam [31:0] MARGIN_WORD = `MTM_MAX_PKT >> SPARE_SHIFT;
  localparam [SPARE_W:0] MARGIN_UNITS = MARGIN_WORD[SPARE_W:0];

  wire eval_covers = p5_rate_ok_reg && !left_units[LEFT_W-1];
  wire eval_high = |left_units[LEFT_W-2:SPARE_W];
  wire eval_margin = eval_covers && (eval_high || left_units[SPARE_W-1:0] >= MARGIN_UNITS[SPARE_W-1:0]);
  wire bit_ok = eval_covers;
  wire bit_margin = eval_margin && !p5_before_commit;
  wire [SPARE_W-1:0] eval_spare = (!eval_covers || p5_before_commit) ? {SPARE_W{1'b0}} :
      eval_high ? SPARE_MAX : left_units[SPARE_W-1:0];

  // Keep the spare bytes of one queue of each beam. Every decision on that
  // queue takes its length off them, so the queue keeps its bit between
  // checks while they cover it.
  wire [BEAM_W-1:0] dc_beam = dc_queue[QUEUE_W-1:CLASS_W];
  wire [CLASS_W-1:0] dc_class = dc_queue[CLASS_W-1:0];
  wire [SPARE_W-1:0] dc_spare = spare_reg[dc_beam*SPARE_W+:SPARE_W];
  wire [SPARE_W+1:0] dc_left = {2'b00, dc_spare} - {1'b0, dc_units};
  wire dc_tagged = tag_reg[dc_beam*CLASS_W+:CLASS_W] == dc_class;
  wire dc_covers = dc_tagged && !dc_left[SPARE_W+1];

  // A set margin vouches for 9,216 bytes after every charge so far, so a
  // decision that finds it leaves the queue at least 9,216 bytes less its
  // length. The queue takes the tag with that figure.
  wire [SPARE_W:0] margin_left = MARGIN_UNITS - dc_units;
  wire dc_margin = margin_reg[dc_queue] && !margin_left[SPARE_W];
  wire margin_better = dc_margin && (!dc_covers || margin_left[SPARE_W-1:0] > dc_left[SPARE_W-1:0]);
  wire [SPARE_W-1:0] dc_spare_next = margin_better ? margin_left[SPARE_W-1:0] :
      dc_covers ? dc_left[SPARE_W-1:0] : {SPARE_W{1'b0}};

  // Keep one more figure for the last queue that spent its margin on a
  // decision without taking its beam's tag, because the tag was busy. Every
  // later decision on that queue takes its length off, so the figure stays
  // below the queue's bucket and covers a second decision before the check.
  reg extra_valid_reg;
  reg [QUEUE_W-1:0] extra_queue_reg;
  reg [SPARE_W-1:0] extra_spare_reg;

  wire extra_match = extra_valid_reg && extra_queue_reg == dc_queue;
  wire [SPARE_W+1:0] extra_left = {2'b00, extra_spare_reg} - {1'b0, dc_units};
  wire extra_covers = extra_match && !extra_left[SPARE_W+1];

  // Leave the tag with its queue while a decision of it waits or its charge
  // is in flight. Its next decision can come before the check of its last
  // charge, and only the figure covers that decision.
  wire [CLASS_W-1:0] p5_class = p5_queue_reg[CLASS_W-1:0];
  wire [QUEUE_W-1:0] p5_holder = {p5_beam, tag_reg[p5_beam*CLASS_W+:CLASS_W]};
  wire [QUEUE_W-1:0] dc_holder = {dc_beam, tag_reg[dc_beam*CLASS_W+:CLASS_W]};
  reg p5_holder_busy;
  reg dc_holder_busy;

  always @(*) begin
    p5_holder_busy = (dc_valid && dc_queue == p5_holder) ||
        (p1_charge_reg && p1_queue_reg == p5_holder) || (p2_charge_op_reg && p2_queue_reg == p5_holder) ||
        (p3_charge_op_reg && p3_queue_reg == p5_holder) || (p4_charge_op_reg && p4_queue_reg == p5_holder);
    dc_holder_busy =
        (p1_charge_reg && p1_queue_reg == dc_holder) || (p2_charge_op_reg && p2_queue_reg == dc_holder) ||
        (p3_charge_op_reg && p3_queue_reg == dc_holder) || (p4_charge_op_reg && p4_queue_reg == dc_holder);
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (slot < wait_count_reg && wait_queue_reg[slot] == p5_holder) p5_holder_busy = 1'b1;
      if (slot < wait_count_reg && wait_queue_reg[slot] == dc_holder) dc_holder_busy = 1'b1;
    end
  end

  // Move the tag to a checked queue, whose figure now holds every waiting
  // decision, unless a full pass made the check or the holder is busy. A
  // decision that takes the tag in the same cycle goes first, except on the
  // checked queue itself, whose figure already counts it.
  wire p5_tagged = p5_holder == p5_queue_reg;
  wire dc_take = dc_valid && (dc_tagged || (dc_margin && !dc_holder_busy));
  wire p5_retag = p5_valid_reg && !p5_full_reg && (p5_tagged || !p5_holder_busy) &&
      (dc_at_p5 || !(dc_take && dc_beam == p5_beam));

  always @(posedge clk) begin
    if (!rst_n) begin
      ok_reg     <= {NUM_QUEUES{1'b0}};
      margin_reg <= {NUM_QUEUES{1'b0}};
    end else begin
      for (queue = 0; queue < NUM_QUEUES; queue = queue + 1) begin
        if (p5_valid_reg && p5_queue_reg == queue[QUEUE_W-1:0]) begin
          ok_reg[queue]     <= bit_ok;
          margin_reg[queue] <= bit_margin;
        end else if (dc_valid && dc_queue == queue[QUEUE_W-1:0]) begin
          ok_reg[queue]     <= margin_reg[queue] || dc_covers || extra_covers;
          margin_reg[queue] <= 1'b0;
        end
      end
      for (queue = 0; queue < NUM_QUEUES; queue = queue + 1) begin
        if (commit_pulse && written_reg[queue>>CLASS_W]) begin
          margin_reg[queue] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tag_reg   <= {(NUM_BEAMS * CLASS_W) {1'b0}};
      spare_reg <= {(NUM_BEAMS * SPARE_W) {1'b0}};
    end else begin
      for (beam = 0; beam < NUM_BEAMS; beam = beam + 1) begin
        if (p5_retag && p5_beam == beam[BEAM_W-1:0]) begin
          tag_reg[beam*CLASS_W+:CLASS_W]   <= p5_class;
          spare_reg[beam*SPARE_W+:SPARE_W] <= eval_spare;
        end else if (dc_take && dc_beam == beam[BEAM_W-1:0]) begin
          tag_reg[beam*CLASS_W+:CLASS_W]   <= dc_class;
          spare_reg[beam*SPARE_W+:SPARE_W] <= dc_spare_next;
        end
      end
      for (beam = 0; beam < NUM_BEAMS; beam = beam + 1) begin
        if (commit_pulse && written_reg[beam]) begin
          spare_reg[beam*SPARE_W+:SPARE_W] <= {SPARE_W{1'b0}};
        end
      end
    end
  end

  // Record a margin spent without the tag, or take a decision off the record.
  // A commit drops the record, as it clears the margins.
  always @(posedge clk) begin
    if (!rst_n || commit_pulse) begin
      extra_valid_reg <= 1'b0;
    end else if (dc_valid && dc_margin && !dc_take) begin
      extra_valid_reg <= 1'b1;
    end else if (extra_match) begin
      extra_valid_reg <= extra_covers;
    end
  end

  always @(posedge clk) begin
    if (dc_valid && dc_margin && !dc_take) begin
      extra_queue_reg <= dc_queue;
      extra_spare_reg <= margin_left[SPARE_W-1:0];
    end else if (extra_match) begin
      extra_spare_reg <= extra_left[SPARE_W-1:0];
    end
  end

  // Pick the next queue for the sweep, the next queue after the last one
  // checked whose bits are not both set. Search in two levels, the groups and
  // then the queues of one group, and find the queue after the sweep and the
  // sweep itself apart, so that the issue of this cycle only selects between
  // them at the end.
  localparam LOW_W = QUEUE_W / 2;
  localparam GROUP_SIZE = 1 << LOW_W;
  localparam HIGH_W = QUEUE_W - LOW_W;
  localparam GROUPS = 1 << HIGH_W;

  wire [NUM_QUEUES-1:0] wanted = ~(ok_reg & margin_reg);
  wire [HIGH_W-1:0] sweep_group = sweep_reg[QUEUE_W-1:LOW_W];
  wire [LOW_W-1:0] sweep_low = sweep_reg[LOW_W-1:0];
  reg [GROUPS-1:0] group_any;
  reg [LOW_W-1:0] group_first[0:GROUPS-1];
  integer group;
  integer member;

  // Find the first wanted queue of every group
  always @(*) begin
    for (group = 0; group < GROUPS; group = group + 1) begin
      group_any[group]   = 1'b0;
      group_first[group] = {LOW_W{1'b0}};
      for (member = GROUP_SIZE - 1; member >= 0; member = member - 1) begin
        if (wanted[group*GROUP_SIZE+member]) begin
          group_any[group]   = 1'b1;
          group_first[group] = member[LOW_W-1:0];
        end
      end
    end
  end

  // Find the first wanted queue after the sweep in its own group
  wire [GROUP_SIZE-1:0] own_wanted = wanted[sweep_group*GROUP_SIZE+:GROUP_SIZE];
  reg own_found;
  reg [LOW_W-1:0] own_first;

  always @(*) begin
    own_found = 1'b0;
    own_first = {LOW_W{1'b0}};
    for (member = GROUP_SIZE - 1; member >= 0; member = member - 1) begin
      if (own_wanted[member] && member > sweep_low) begin
        own_found = 1'b1;
        own_first = member[LOW_W-1:0];
      end
    end
  end

  // Find the first group with a wanted queue after the sweep's group, and the
  // first such group of all
  reg later_found;
  reg [HIGH_W-1:0] later_group;
  reg found_any;
  reg [HIGH_W-1:0] any_group;

  always @(*) begin
    later_found = 1'b0;
    later_group = {HIGH_W{1'b0}};
    found_any   = 1'b0;
    any_group   = {HIGH_W{1'b0}};
    for (group = GROUPS - 1; group >= 0; group = group - 1) begin
      if (group_any[group] && group > sweep_group) begin
        later_found = 1'b1;
        later_group = group[HIGH_W-1:0];
      end
      if (group_any[group]) begin
        found_any = 1'b1;
        any_group = group[HIGH_W-1:0];
      end
    end
  end

  wire found_after = own_found || later_found;
  wire [QUEUE_W-1:0] first_after = own_found ? {sweep_group, own_first} :
      {later_group, group_first[later_group]};
  wire [QUEUE_W-1:0] first_any = {any_group, group_first[any_group]};

  // Keep the sweep on its queue while nothing checked it and it is still wanted
  wire sweep_checked = issue_search || (issue_full && full_index_reg == sweep_reg);
  wire stay = !sweep_checked && own_wanted[sweep_low];

  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_reg       <= {QUEUE_W{1'b0}};
      sweep_found_reg <= 1'b0;
    end else begin
      sweep_reg       <= stay ? sweep_reg : found_after ? first_after : first_any;
      sweep_found_reg <= stay || found_after || found_any;
    end
  end

  // Start a full pass at each commit and every 2^(TIME_W-2) cycles, so that
  // every bucket is written back before its elapsed time can wrap
  wire refresh_due = time_now[REFRESH_W-1:0] == {REFRESH_W{1'b0}};
  wire full_start = commit_pulse || (refresh_due && !full_reg);
  wire full_end = full_visit && (&full_index_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      full_index_reg <= {QUEUE_W{1'b0}};
      full_reg       <= 1'b0;
      sync_reg       <= 1'b0;
    end else begin
      if (full_start) begin
        full_index_reg <= {QUEUE_W{1'b0}};
        full_reg       <= 1'b1;
        sync_reg       <= commit_pulse;
      end else if (full_end) begin
        full_index_reg <= {QUEUE_W{1'b0}};
        full_reg       <= 1'b0;
        sync_reg       <= 1'b0;
      end else if (full_visit) begin
        full_index_reg <= full_index_reg + 1'b1;
      end
    end
  end

  // Count the cycles since the pass's last visit, up to its due count
  always @(posedge clk) begin
    if (!rst_n || full_start || full_visit) begin
      full_wait_reg <= {FULL_WAIT_W{1'b0}};
    end else if (full_reg && !full_due) begin
      full_wait_reg <= full_wait_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      sync_tail_reg <= 1'b0;
    end else if (commit_pulse) begin
      sync_tail_reg <= 1'b1;
    end else if (p5_valid_reg && p5_last_reg && !sync_reg) begin
      sync_tail_reg <= 1'b0;
    end
  end

  assign sync_busy = sync_tail_reg;

  // Answer the host: parameters at once, tokens from stage 1
  reg host_done_reg;
  reg host_busy_reg;
  reg host_read_reg;
  reg host_field_reg;
  reg host_tokens_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      host_done_reg <= 1'b0;
    end else begin
      host_done_reg <= issue_host;
    end
  end

  always @(posedge clk) begin
    if (issue_host) begin
      host_busy_reg   <= host_refused;
      host_read_reg   <= host_kind == HOST_READ;
      host_tokens_reg <= host_kind == HOST_TOKENS;
      host_field_reg  <= host_field;
    end
  end

  wire [HALF_W-1:0] shadow_half = bank ? half0 : half1;
  wire [RATE_W-1:0] shadow_field = host_field_reg ? shadow_half[HALF_W-1:RATE_W] :
      shadow_half[RATE_W-1:0];

  assign host_done = host_done_reg;
  assign host_busy = host_busy_reg;
  assign host_data = host_tokens_reg ? bucket_rdata[TOKEN_W-1:0] :
      host_read_reg ? {{(TOKEN_W - RATE_W) {1'b0}}, shadow_field} : {TOKEN_W{1'b0}};

  assign queue_ok = ok_reg;

endmodule
