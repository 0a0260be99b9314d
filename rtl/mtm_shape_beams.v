// Malaga-TM shaper beam engine

`include "mtm_defs.vh"

module mtm_shape_beams #(
    parameter BEAM_W = `MTM_BEAM_W,
    parameter TIME_W = 16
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
    input wire [    BEAM_W-1:0] dc_beam,
    input wire [`MTM_LEN_W-1:0] dc_length,

    input wire                  sc_valid,
    input wire [    BEAM_W-1:0] sc_beam,
    input wire [`MTM_LEN_W-1:0] sc_length,
    input wire [`MTM_LEN_W-1:0] sc_sent,

    output wire [`MTM_CHARGE_FREE_W-1:0] free_count,

    input  wire                    host_valid,
    output wire                    host_ready,
    input  wire [             1:0] host_kind,
    input  wire [             1:0] host_field,
    input  wire [      BEAM_W-1:0] host_beam,
    input  wire [ `MTM_RATE_W-1:0] host_value,
    output wire                    host_done,
    output wire                    host_busy,
    output wire [`MTM_TOKEN_W-1:0] host_data,

    output wire [(1<<BEAM_W)-1:0] cir_ok,
    output wire [(1<<BEAM_W)-1:0] pir_ok,
    output wire                   sync_busy
);

  localparam NUM_BEAMS = 1 << BEAM_W;
  localparam LEN_W = `MTM_LEN_W;
  localparam TOKEN_W = `MTM_TOKEN_W;
  localparam RATE_W = `MTM_RATE_W;
  localparam DEPTH_W = `MTM_DEPTH_W;
  localparam FRAC = `MTM_RATE_FRAC;
  localparam OWED_W = LEN_W + 2;
  localparam CHARGE_W = OWED_W;
  localparam INT_W = TOKEN_W - FRAC;

  // Bucket word: CIR tokens, PIR tokens, refill time, epoch
  localparam BUCKET_W = 2 * TOKEN_W + TIME_W + 1;
  localparam STAMP_LSB = 2 * TOKEN_W;
  localparam EPOCH_BIT = 2 * TOKEN_W + TIME_W;

  // Parameter word: one half per bank, each CIR, PIR, CBS and PBS
  localparam HALF_W = 2 * RATE_W + 2 * DEPTH_W;
  localparam PARAM_W = 2 * HALF_W;

  // The smallest macro is 64 words deep, and a 32-word bucket array would
  // otherwise become 3,424 flops
  localparam BUCKET_DEPTH = (NUM_BEAMS < 64) ? 64 : NUM_BEAMS;
  localparam BUCKET_ADDR_W = $clog2(BUCKET_DEPTH);

  // Reset values
  localparam [RATE_W-1:0] RESET_CIR = {RATE_W{1'b0}};
  localparam [RATE_W-1:0] RESET_PIR = {RATE_W{1'b1}};
  localparam [DEPTH_W-1:0] RESET_DEPTH = 24'd16384;
  localparam [TOKEN_W-1:0] RESET_TOKENS = {
    {(TOKEN_W - DEPTH_W - FRAC) {1'b0}}, RESET_DEPTH, {FRAC{1'b0}}
  };
  localparam [HALF_W-1:0] RESET_HALF = {RESET_DEPTH, RESET_DEPTH, RESET_PIR, RESET_CIR};

  // Operations
  localparam KIND_W = 2;
  localparam [KIND_W-1:0] OP_EVAL = 2'd0;
  localparam [KIND_W-1:0] OP_CHARGE = 2'd1;
  localparam [KIND_W-1:0] OP_TOKENS = 2'd2;

  localparam [1:0] HOST_TOKENS = 2'd0;
  localparam [1:0] HOST_READ = 2'd1;
  localparam [1:0] HOST_WRITE = 2'd2;

  localparam [TIME_W-1:0] STAGE_TIME = 4;

  // Spare bytes are kept in units of 1,024 bytes up to 15,360 bytes
  localparam SPARE_W = 4;
  localparam SPARE_SHIFT = 10;
  localparam [SPARE_W-1:0] SPARE_MAX = {SPARE_W{1'b1}};

  integer beam;

  // Initialization
  reg init_active_reg;
  reg [BEAM_W-1:0] init_index_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_active_reg <= 1'b1;
      init_index_reg  <= {BEAM_W{1'b0}};
    end else if (init_active_reg) begin
      init_index_reg <= init_index_reg + 1'b1;
      if (&init_index_reg) begin
        init_active_reg <= 1'b0;
      end
    end
  end

  assign init_done = !init_active_reg;

  // Charges waiting for the bucket RAM
  localparam CHARGES = `MTM_CHARGE_SLOTS;
  localparam CHARGE_PTR_W = 3;

  wire charge_valid;
  wire [BEAM_W-1:0] charge_beam;
  wire [CHARGE_W-1:0] charge_sent;
  wire charge_pop;
  wire charge_space;

  // Stage word of stages 2 to 5
  localparam ST_BEAM = 0;
  localparam ST_SYNC_LAST = BEAM_W;
  localparam ST_WRITE = BEAM_W + 1;
  localparam ST_CROSS = BEAM_W + 2;
  localparam ST_EPOCH = BEAM_W + 3;
  localparam ST_CIR_RATE = BEAM_W + 4;
  localparam ST_PIR_RATE = BEAM_W + 5;
  localparam ST_CHARGE = BEAM_W + 6;
  localparam STAGE_W = BEAM_W + 6 + CHARGE_W;

  // Pipeline stages
  reg p1_valid_reg;
  reg [KIND_W-1:0] p1_kind_reg;
  reg [BEAM_W-1:0] p1_beam_reg;
  reg p1_sync_reg;
  reg p1_last_reg;
  reg p1_charge_reg;
  reg p1_retry_reg;
  reg p2_valid_reg;
  reg p3_valid_reg;
  reg p4_valid_reg;
  reg p5_valid_reg;
  reg [STAGE_W-1:0] p2_stage_reg;
  reg [STAGE_W-1:0] p3_stage_reg;
  reg [STAGE_W-1:0] p4_stage_reg;
  reg [STAGE_W-1:0] p5_stage_reg;
  reg p2_owes_reg;
  reg p3_owes_reg;
  reg p4_owes_reg;
  reg p5_owes_reg;
  reg [OWED_W-1:0] p5_owed_reg;

  wire [BEAM_W-1:0] p2_beam = p2_stage_reg[ST_BEAM+:BEAM_W];
  wire [BEAM_W-1:0] p3_beam = p3_stage_reg[ST_BEAM+:BEAM_W];
  wire [BEAM_W-1:0] p4_beam = p4_stage_reg[ST_BEAM+:BEAM_W];
  wire [BEAM_W-1:0] p5_beam = p5_stage_reg[ST_BEAM+:BEAM_W];
  wire [CHARGE_W-1:0] p3_charge = p3_stage_reg[ST_CHARGE+:CHARGE_W];
  wire [CHARGE_W-1:0] p4_charge = p4_stage_reg[ST_CHARGE+:CHARGE_W];
  wire [CHARGE_W-1:0] p5_charge = p5_stage_reg[ST_CHARGE+:CHARGE_W];
  wire p5_write = p5_stage_reg[ST_WRITE];
  wire p5_cross = p5_stage_reg[ST_CROSS];
  wire p5_epoch = p5_stage_reg[ST_EPOCH];
  wire p5_sync_last = p5_stage_reg[ST_SYNC_LAST];
  wire p5_cir_rate_ok = p5_stage_reg[ST_CIR_RATE];
  wire p5_pir_rate_ok = p5_stage_reg[ST_PIR_RATE];

  // Committed bytes not yet charged, their changes a cycle before they are
  // added, eligibility and margins
  localparam LOW_BEAM_W = BEAM_W - BEAM_W / 2;
  localparam LOW_BEAMS = 1 << LOW_BEAM_W;
  localparam HIGH_BEAMS = 1 << (BEAM_W / 2);

  reg [NUM_BEAMS*OWED_W-1:0] owed_reg;
  reg [HIGH_BEAMS-1:0] change_dc_high_reg;
  reg [LOW_BEAMS-1:0] change_dc_low_reg;
  reg [OWED_W-1:0] change_dc_length_reg;
  reg [HIGH_BEAMS-1:0] change_sc_high_reg;
  reg [LOW_BEAMS-1:0] change_sc_low_reg;
  reg [OWED_W-1:0] change_unsent_reg;
  reg [HIGH_BEAMS-1:0] change_drop_high_reg;
  reg [LOW_BEAMS-1:0] change_drop_low_reg;
  reg [OWED_W-1:0] change_charge_reg;

  reg [NUM_BEAMS-1:0] cir_ok_reg;
  reg [NUM_BEAMS-1:0] pir_ok_reg;
  reg [NUM_BEAMS*SPARE_W-1:0] cir_spare_reg;
  reg [NUM_BEAMS*SPARE_W-1:0] pir_spare_reg;
  reg [NUM_BEAMS-1:0] recheck_reg;

  // Sweep and bank synchronization
  reg [BEAM_W-1:0] sweep_reg;
  reg sync_reg;

  // Keep the charges in a FIFO. A close of the beam of the newest entry adds to
  // it, unless that entry is being taken in stage 1, so one busy beam needs one
  // entry and not one per packet. Each entry is a charge slot that deq reserved
  // before the copy started, so a close with bytes always finds room.
  reg [BEAM_W-1:0] fifo_beam_reg[0:CHARGES-1];
  reg [CHARGE_W-1:0] fifo_sent_reg[0:CHARGES-1];
  reg [CHARGE_PTR_W-1:0] fifo_read_reg;
  reg [CHARGE_PTR_W-1:0] fifo_write_reg;
  reg [CHARGE_PTR_W:0] fifo_count_reg;

  wire [CHARGE_PTR_W-1:0] fifo_tail = fifo_write_reg - 1'b1;
  wire close_charges = sc_valid && sc_sent != {LEN_W{1'b0}};
  wire head_taken = p1_valid_reg && p1_charge_reg && !p1_retry_reg;
  wire tail_open = fifo_count_reg != {(CHARGE_PTR_W + 1) {1'b0}} &&
      !(head_taken && fifo_count_reg == {{CHARGE_PTR_W{1'b0}}, 1'b1});
  wire close_merge = close_charges && tail_open && fifo_beam_reg[fifo_tail] == sc_beam;
  wire close_push = close_charges && !close_merge;

  always @(posedge clk) begin
    if (!rst_n || dp_rst) begin
      fifo_read_reg  <= {CHARGE_PTR_W{1'b0}};
      fifo_write_reg <= {CHARGE_PTR_W{1'b0}};
      fifo_count_reg <= {(CHARGE_PTR_W + 1) {1'b0}};
    end else begin
      if (close_push && charge_space) begin
        fifo_write_reg <= fifo_write_reg + 1'b1;
      end
      if (charge_pop) begin
        fifo_read_reg <= fifo_read_reg + 1'b1;
      end
      fifo_count_reg <= fifo_count_reg + {{CHARGE_PTR_W{1'b0}}, close_push && charge_space} -
          {{CHARGE_PTR_W{1'b0}}, charge_pop};
    end
  end

  always @(posedge clk) begin
    if (close_merge) begin
      fifo_sent_reg[fifo_tail] <= fifo_sent_reg[fifo_tail] + {{(CHARGE_W - LEN_W) {1'b0}}, sc_sent};
    end else if (close_push && charge_space) begin
      fifo_beam_reg[fifo_write_reg] <= sc_beam;
      fifo_sent_reg[fifo_write_reg] <= {{(CHARGE_W - LEN_W) {1'b0}}, sc_sent};
    end
  end

  assign charge_space = fifo_count_reg != CHARGES;
  assign charge_valid = fifo_count_reg != {(CHARGE_PTR_W + 1) {1'b0}};
  assign charge_beam  = fifo_beam_reg[fifo_read_reg];
  assign charge_sent  = fifo_sent_reg[fifo_read_reg];

  // Return the slots freed by a merge and by a charge leaving the FIFO
  reg [`MTM_CHARGE_FREE_W-1:0] free_count_reg;

  always @(posedge clk) begin
    if (!rst_n || dp_rst) begin
      free_count_reg <= {`MTM_CHARGE_FREE_W{1'b0}};
    end else begin
      free_count_reg <= {{(`MTM_CHARGE_FREE_W - 1) {1'b0}}, close_merge} +
          {{(`MTM_CHARGE_FREE_W - 1) {1'b0}}, charge_pop};
    end
  end

  assign free_count = free_count_reg;

  // Find beams with an operation in flight
  wire [NUM_BEAMS-1:0] in_flight;
  genvar slot;
  generate
    for (slot = 0; slot < NUM_BEAMS; slot = slot + 1) begin : g_flight
      assign in_flight[slot] =
          (p1_valid_reg && p1_kind_reg != OP_TOKENS && p1_beam_reg == slot) ||
          (p2_valid_reg && p2_beam == slot) ||
          (p3_valid_reg && p3_beam == slot) ||
          (p4_valid_reg && p4_beam == slot) ||
          (p5_valid_reg && p5_beam == slot);
    end
  endgenerate

  // Pick the lowest beam waiting for a check after a decision
  reg recheck_found;
  reg [BEAM_W-1:0] recheck_beam;

  always @(*) begin
    recheck_found = 1'b0;
    recheck_beam  = {BEAM_W{1'b0}};
    for (beam = NUM_BEAMS - 1; beam >= 0; beam = beam - 1) begin
      if (recheck_reg[beam] && !in_flight[beam]) begin
        recheck_found = 1'b1;
        recheck_beam  = beam[BEAM_W-1:0];
      end
    end
  end

  // Pick the lowest beam whose parameters the last commit changed. In the
  // commit cycle itself the written beams are taken, because a check issued
  // then reads the new bank in stage 1 and reaches stage 5 after the pulse's
  // four cycles.
  reg [NUM_BEAMS-1:0] written_reg;
  reg [NUM_BEAMS-1:0] changed_reg;
  reg changed_found;
  reg [BEAM_W-1:0] changed_beam;

  wire [NUM_BEAMS-1:0] changed_now = commit_pulse ? written_reg : changed_reg;

  always @(*) begin
    changed_found = 1'b0;
    changed_beam  = {BEAM_W{1'b0}};
    for (beam = NUM_BEAMS - 1; beam >= 0; beam = beam - 1) begin
      if (changed_now[beam] && !in_flight[beam]) begin
        changed_found = 1'b1;
        changed_beam  = beam[BEAM_W-1:0];
      end
    end
  end

  // Issue one operation a cycle: a check of a changed beam, charge, host,
  // recheck, then sweep. Other checks wait while a charge can issue, because
  // their writes would keep the charges out. Nothing issues while stage 5
  // writes the bucket RAM or stage 1 copies a parameter word.
  wire port_free = init_done && !(p5_valid_reg && p5_write) && !(p1_valid_reg && p1_sync_reg);
  wire host_locked = shadow_locked || commit_pulse;
  wire host_param = host_kind != HOST_TOKENS;
  wire host_refused = host_param && host_locked;

  // A charge that met a bucket of the old epoch waits in the retry register, so
  // that the charges behind it need not wait for the bucket's crossing write
  reg retry_valid_reg;
  reg [BEAM_W-1:0] retry_beam_reg;
  reg [CHARGE_W-1:0] retry_sent_reg;

  // A check of a changed beam goes ahead of a waiting charge, but the next free
  // cycle after it belongs to the charges, so they keep every other issue and
  // the charge FIFO cannot fill. The test takes no account of a charge held by
  // its beam in flight, which keeps the FIFO read off the path to the issue.
  reg changed_yield_reg;

  wire charges_wait = charge_valid || retry_valid_reg;
  wire issue_changed = port_free && changed_found && !(changed_yield_reg && charges_wait);
  wire issue_retry = port_free && !issue_changed && retry_valid_reg && !in_flight[retry_beam_reg];
  wire issue_fifo = port_free && !issue_changed && !issue_retry && charge_valid &&
      !in_flight[charge_beam];
  wire issue_charge = issue_retry || issue_fifo;
  wire issue_host = port_free && !issue_changed && !issue_charge && host_valid;
  wire changed_wait = |changed_now;

  // Let the other checks go while every waiting charge is held by its own beam
  // in stages 2 to 5. Their writes then come after the charge can issue. A
  // beam in stage 1 keeps the cycle closed, because a check would write in
  // the first cycle in which a charge of that beam can issue.
  wire p1_holds = p1_valid_reg && p1_kind_reg != OP_TOKENS &&
      ((charge_valid && p1_beam_reg == charge_beam) || (retry_valid_reg && p1_beam_reg == retry_beam_reg));
  wire charges_held = !issue_charge && !p1_holds;
  wire issue_recheck = port_free && !changed_wait && charges_held && !host_valid && recheck_found;
  wire issue_sweep = port_free && !changed_wait && charges_held && !host_valid &&
      !recheck_found && !in_flight[sweep_reg];
  wire issue_bucket = issue_changed || issue_charge || issue_recheck || issue_sweep ||
      (issue_host && host_kind == HOST_TOKENS);

  always @(posedge clk) begin
    if (!rst_n || dp_rst) begin
      changed_yield_reg <= 1'b0;
    end else if (issue_changed) begin
      changed_yield_reg <= 1'b1;
    end else if (port_free) begin
      changed_yield_reg <= 1'b0;
    end
  end

  reg [BEAM_W-1:0] issue_beam;
  reg [KIND_W-1:0] issue_kind;

  always @(*) begin
    if (issue_changed) begin
      issue_beam = changed_beam;
      issue_kind = OP_EVAL;
    end else if (issue_charge) begin
      issue_beam = issue_retry ? retry_beam_reg : charge_beam;
      issue_kind = OP_CHARGE;
    end else if (issue_host) begin
      issue_beam = host_beam;
      issue_kind = OP_TOKENS;
    end else if (issue_recheck) begin
      issue_beam = recheck_beam;
      issue_kind = OP_EVAL;
    end else begin
      issue_beam = sweep_reg;
      issue_kind = OP_EVAL;
    end
  end

  // Count any check or charge of the sweep's beam as the sweep's visit,
  // because a beam decided every 6 cycles has an operation in flight in
  // nearly every cycle and would hold the sweep. Each reads the bucket and the
  // parameter word and writes back a bucket of the old epoch, as the sweep's
  // own check does. The sources are compared apart, so that the choice of the
  // issue does not come ahead of the compare.
  wire sweep_visit = issue_sweep || (issue_changed && changed_beam == sweep_reg) ||
      (issue_retry && retry_beam_reg == sweep_reg) || (issue_fifo && charge_beam == sweep_reg) ||
      (issue_recheck && recheck_beam == sweep_reg);

  assign host_ready = issue_host;

  // Bucket RAM
  wire [BUCKET_W-1:0] bucket_rdata;
  wire signed [TOKEN_W-1:0] cir_tokens_next;
  wire signed [TOKEN_W-1:0] pir_tokens_next;
  wire cir_stale;
  wire pir_stale;
  wire [TIME_W-1:0] write_stamp = p5_cross ? commit_time : time_now - STAGE_TIME;
  wire bucket_write = init_active_reg || (p5_valid_reg && p5_write);
  wire [BEAM_W-1:0] bucket_beam = init_active_reg ? init_index_reg :
      bucket_write ? p5_beam : issue_beam;
  wire [BUCKET_W-1:0] bucket_wdata = init_active_reg ?
      {1'b0, {TIME_W{1'b0}}, RESET_TOKENS, RESET_TOKENS} :
      {p5_epoch, write_stamp, pir_tokens_next, cir_tokens_next};

  mtm_ram_sp #(
      .DEPTH         (BUCKET_DEPTH),
      .WIDTH         (BUCKET_W),
      .PARTIAL_WRITES(0)
  ) u_buckets (
      .clk  (clk),
      .en   (bucket_write || issue_bucket),
      .we   (bucket_write),
      .addr ({{(BUCKET_ADDR_W - BEAM_W) {1'b0}}, bucket_beam}),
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
  wire [BEAM_W-1:0] param_beam = init_active_reg ? init_index_reg :
      copy_write ? p1_beam_reg : issue_beam;
  wire [HALF_W-1:0] host_field_mask = {{(HALF_W - RATE_W) {1'b0}}, {RATE_W{1'b1}}} << (host_field * RATE_W);
  wire [HALF_W-1:0] host_field_data = {{(HALF_W - RATE_W) {1'b0}}, host_value} << (host_field * RATE_W);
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
      .DEPTH(NUM_BEAMS),
      .WIDTH(PARAM_W)
  ) u_params (
      .clk  (clk),
      .en   (param_write || issue_bucket || (issue_host && host_kind == HOST_READ)),
      .we   (param_write),
      .addr (param_beam),
      .wdata(param_wdata),
      .wmask(param_wmask),
      .rdata(param_rdata)
  );

  // Stage 1: the words arrive. A bucket last refilled in the other bank's epoch
  // is only brought up to the commit cycle with its old rate, and a charge that
  // finds it so stays in its FIFO and issues again.
  wire word_epoch = bucket_rdata[EPOCH_BIT];
  wire [TIME_W-1:0] word_stamp = bucket_rdata[EPOCH_BIT-1:STAMP_LSB];
  wire [HALF_W-1:0] refill_half = word_epoch ? half1 : half0;
  wire crossing = word_epoch != bank;
  wire p1_bucket_op = p1_valid_reg && p1_kind_reg != OP_TOKENS;
  wire p1_charge_now = p1_valid_reg && p1_charge_reg && !crossing;
  wire p1_charge_later = p1_valid_reg && p1_charge_reg && crossing && !p1_retry_reg && !retry_valid_reg;
  wire [CHARGE_W-1:0] p1_sent = p1_retry_reg ? retry_sent_reg : charge_sent;

  assign charge_pop = (p1_charge_now || p1_charge_later) && !p1_retry_reg;

  always @(posedge clk) begin
    if (!rst_n || dp_rst) begin
      retry_valid_reg <= 1'b0;
    end else if (p1_charge_later) begin
      retry_valid_reg <= 1'b1;
    end else if (p1_charge_now && p1_retry_reg) begin
      retry_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (p1_charge_later) begin
      retry_beam_reg <= p1_beam_reg;
      retry_sent_reg <= charge_sent;
    end
  end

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

  always @(posedge clk) begin
    p1_kind_reg  <= issue_kind;
    p1_retry_reg <= issue_retry;
    p1_beam_reg  <= issue_beam;
    p1_sync_reg  <= sweep_visit && sync_reg;
    p1_last_reg  <= sweep_visit && sync_reg && (&sweep_reg);
  end

  // Drop the charges in flight at a soft reset
  always @(posedge clk) begin
    if (!rst_n || dp_rst) begin
      p1_charge_reg <= 1'b0;
      p2_owes_reg   <= 1'b0;
      p3_owes_reg   <= 1'b0;
      p4_owes_reg   <= 1'b0;
      p5_owes_reg   <= 1'b0;
    end else begin
      p1_charge_reg <= issue_charge;
      p2_owes_reg   <= p1_charge_now;
      p3_owes_reg   <= p2_owes_reg;
      p4_owes_reg   <= p3_owes_reg;
      p5_owes_reg   <= p4_owes_reg;
    end
  end

  // Pack the stage word and move it down the pipeline
  wire [STAGE_W-1:0] p1_stage = {
    p1_charge_now ? p1_sent : {CHARGE_W{1'b0}},
    active_half[2*RATE_W-1:RATE_W] != {RATE_W{1'b0}},
    active_half[RATE_W-1:0] != {RATE_W{1'b0}},
    crossing ? bank : word_epoch,
    crossing,
    (p1_kind_reg == OP_CHARGE) || crossing,
    p1_last_reg,
    p1_beam_reg
  };

  always @(posedge clk) begin
    p2_stage_reg <= p1_stage;
    p3_stage_reg <= p2_stage_reg | ({{(STAGE_W - 1) {1'b0}}, cir_stale || pir_stale} << ST_WRITE);
    p4_stage_reg <= p3_stage_reg;
    p5_stage_reg <= p4_stage_reg;
  end

  // Cap a crossing bucket at the smaller depth, because the new depth holds
  // from the commit cycle on
  wire [DEPTH_W-1:0] old_cbs = refill_half[2*RATE_W+DEPTH_W-1:2*RATE_W];
  wire [DEPTH_W-1:0] old_pbs = refill_half[HALF_W-1:2*RATE_W+DEPTH_W];
  wire [DEPTH_W-1:0] new_cbs = active_half[2*RATE_W+DEPTH_W-1:2*RATE_W];
  wire [DEPTH_W-1:0] new_pbs = active_half[HALF_W-1:2*RATE_W+DEPTH_W];
  wire [DEPTH_W-1:0] cbs_depth = (crossing && new_cbs < old_cbs) ? new_cbs : old_cbs;
  wire [DEPTH_W-1:0] pbs_depth = (crossing && new_pbs < old_pbs) ? new_pbs : old_pbs;

  // Refill and charge both buckets
  mtm_shape_refill #(
      .TIME_W  (TIME_W),
      .CHARGE_W(CHARGE_W)
  ) u_cir (
      .clk           (clk),
      .in_tokens     (bucket_rdata[TOKEN_W-1:0]),
      .in_time_now   (time_now),
      .in_commit_time(commit_time),
      .in_stamp      (word_stamp),
      .in_crossing   (crossing),
      .in_rate       (refill_half[RATE_W-1:0]),
      .in_depth      (cbs_depth),
      .charge        (p3_charge),
      .floor_enable  (1'b1),
      .out_tokens    (cir_tokens_next),
      .stale         (cir_stale)
  );

  mtm_shape_refill #(
      .TIME_W  (TIME_W),
      .CHARGE_W(CHARGE_W)
  ) u_pir (
      .clk           (clk),
      .in_tokens     (bucket_rdata[2*TOKEN_W-1:TOKEN_W]),
      .in_time_now   (time_now),
      .in_commit_time(commit_time),
      .in_stamp      (word_stamp),
      .in_crossing   (crossing),
      .in_rate       (refill_half[2*RATE_W-1:RATE_W]),
      .in_depth      (pbs_depth),
      .charge        (p3_charge),
      .floor_enable  (1'b0),
      .out_tokens    (pir_tokens_next),
      .stale         (pir_stale)
  );

  // Stage 5 takes the committed bytes as they stand in stage 4, with a
  // decision on the beam in that cycle and less its own charge. A decision in
  // stage 5 is not in that figure and is taken off below. The stage 4
  // decision is counted because a beam decided every six cycles can otherwise
  // lock into a phase in which every check meets a decision.
  wire dc_at_p4 = dc_valid && p4_valid_reg && dc_beam == p4_beam;
  wire dc_at_p5 = dc_valid && p5_valid_reg && dc_beam == p5_beam;
  wire [OWED_W-1:0] p4_owed = owed_reg[p4_beam*OWED_W+:OWED_W];

  // Add the changes that wait for the committed bytes. A waiting charge is
  // never of this beam, because it left stage 5 a cycle ago and the two
  // operations were in flight together.
  reg waiting_dc_at_p4;
  reg waiting_sc_at_p4;

  always @(*) begin
    waiting_dc_at_p4 = 1'b0;
    waiting_sc_at_p4 = 1'b0;
    for (beam = 0; beam < NUM_BEAMS; beam = beam + 1) begin
      if (p4_beam == beam[BEAM_W-1:0]) begin
        waiting_dc_at_p4 = change_dc_high_reg[beam/LOW_BEAMS] && change_dc_low_reg[beam%LOW_BEAMS];
        waiting_sc_at_p4 = change_sc_high_reg[beam/LOW_BEAMS] && change_sc_low_reg[beam%LOW_BEAMS];
      end
    end
  end

  always @(posedge clk) begin
    p5_owed_reg <= p4_owed +
        (waiting_dc_at_p4 ? change_dc_length_reg : {OWED_W{1'b0}}) -
        (waiting_sc_at_p4 ? change_unsent_reg : {OWED_W{1'b0}}) +
        (dc_at_p4 ? {{(OWED_W - LEN_W) {1'b0}}, dc_length} : {OWED_W{1'b0}}) -
        (p4_owes_reg ? {{(OWED_W - CHARGE_W) {1'b0}}, p4_charge} : {OWED_W{1'b0}});
  end

  // Stage 5 holds operations that read the parameters before the commit
  wire p5_before_commit = commit_recent;

  wire signed [INT_W-1:0] cir_whole = cir_tokens_next[TOKEN_W-1:FRAC];
  wire signed [INT_W-1:0] pir_whole = pir_tokens_next[TOKEN_W-1:FRAC];
  wire signed [INT_W-1:0] owed_whole = $signed({{(INT_W - OWED_W) {1'b0}}, p5_owed_reg});
  wire eval_decided = dc_at_p5;

  // Round the spare bytes down and the decided length up, so that a bit
  // computed from them is never early
  wire [SPARE_W:0] dc_units = {{(SPARE_W + SPARE_SHIFT + 1 - LEN_W) {1'b0}}, dc_length[LEN_W-1:SPARE_SHIFT]} +
      {{SPARE_W{1'b0}}, |dc_length[SPARE_SHIFT-1:0]};

  // Take a decision in stage 5 off the check as a third operand, which keeps
  // a second subtraction off the end of the path
  wire signed [INT_W-1:0] eval_dc_bytes = eval_decided ? $signed(
      {{(INT_W - SPARE_W - SPARE_SHIFT - 1) {1'b0}}, dc_units, {SPARE_SHIFT{1'b0}}}
  ) : {INT_W{1'b0}};
  wire signed [INT_W-1:0] cir_diff = cir_whole - owed_whole - eval_dc_bytes;
  wire signed [INT_W-1:0] pir_diff = pir_whole - owed_whole - eval_dc_bytes;
  wire eval_cir_ok = p5_cir_rate_ok && !cir_diff[INT_W-1];
  wire eval_pir_ok = p5_pir_rate_ok && !pir_diff[INT_W-1];

  wire cir_diff_high = |cir_diff[INT_W-2:SPARE_W+SPARE_SHIFT];
  wire pir_diff_high = |pir_diff[INT_W-2:SPARE_W+SPARE_SHIFT];
  wire [SPARE_W-1:0] eval_cir_spare = !eval_cir_ok ? {SPARE_W{1'b0}} :
      cir_diff_high ? SPARE_MAX : cir_diff[SPARE_W+SPARE_SHIFT-1:SPARE_SHIFT];
  wire [SPARE_W-1:0] eval_pir_spare = !eval_pir_ok ? {SPARE_W{1'b0}} :
      pir_diff_high ? SPARE_MAX : pir_diff[SPARE_W+SPARE_SHIFT-1:SPARE_SHIFT];

  // Take the decided length off the spare of the decided beam
  wire [SPARE_W-1:0] dc_cir_spare = cir_spare_reg[dc_beam*SPARE_W+:SPARE_W];
  wire [SPARE_W-1:0] dc_pir_spare = pir_spare_reg[dc_beam*SPARE_W+:SPARE_W];
  wire [SPARE_W+1:0] dc_cir_left = {2'b00, dc_cir_spare} - {1'b0, dc_units};
  wire [SPARE_W+1:0] dc_pir_left = {2'b00, dc_pir_spare} - {1'b0, dc_units};
  wire dc_cir_covers = cir_ok_reg[dc_beam] && !dc_cir_left[SPARE_W+1];
  wire dc_pir_covers = pir_ok_reg[dc_beam] && !dc_pir_left[SPARE_W+1];

  // Track the beams whose depth was written, or a rate written 0, since the
  // last commit. A commit clears their bits, which stay clear until a check
  // that read the new parameters, so no decision is made on a depth or a stop
  // that a commit has replaced. A new non-zero rate needs no hold, because the
  // bucket at the commit is the same and a refill at any rate only adds to it,
  // so a set bit stays true.
  wire host_holds = host_field[1] || host_value == {RATE_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      written_reg <= {NUM_BEAMS{1'b0}};
      changed_reg <= {NUM_BEAMS{1'b0}};
    end else begin
      for (beam = 0; beam < NUM_BEAMS; beam = beam + 1) begin
        if (commit_pulse) begin
          written_reg[beam] <= 1'b0;
        end else if (host_write && host_holds && host_beam == beam[BEAM_W-1:0]) begin
          written_reg[beam] <= 1'b1;
        end
        if (commit_pulse) begin
          changed_reg[beam] <= written_reg[beam];
        end else if (p5_valid_reg && p5_beam == beam[BEAM_W-1:0] && !p5_before_commit) begin
          changed_reg[beam] <= 1'b0;
        end
      end
    end
  end

  wire p5_changed = changed_reg[p5_beam];

  // Update the bits. A check sets each bit and keeps the bytes by which the
  // bucket exceeds the committed bytes. A decision keeps the bit only while
  // those spare bytes cover its length, and takes the length off them, so a
  // beam decided every six cycles keeps its bit between checks. A commit
  // clears both bits and both figures of every beam written since the last
  // commit, and no check from before the commit sets them again, so no
  // decision is made on parameters that the commit replaced. The figures of
  // the other beams still hold, because their parameters did not change.
  always @(posedge clk) begin
    if (!rst_n) begin
      cir_ok_reg    <= {NUM_BEAMS{1'b0}};
      pir_ok_reg    <= {NUM_BEAMS{1'b0}};
      cir_spare_reg <= {(NUM_BEAMS * SPARE_W) {1'b0}};
      pir_spare_reg <= {(NUM_BEAMS * SPARE_W) {1'b0}};
    end else begin
      for (beam = 0; beam < NUM_BEAMS; beam = beam + 1) begin
        if (p5_valid_reg && p5_beam == beam[BEAM_W-1:0] && p5_before_commit && p5_changed) begin
          cir_ok_reg[beam] <= 1'b0;
          pir_ok_reg[beam] <= 1'b0;
          cir_spare_reg[beam*SPARE_W+:SPARE_W] <= {SPARE_W{1'b0}};
          pir_spare_reg[beam*SPARE_W+:SPARE_W] <= {SPARE_W{1'b0}};
        end else if (p5_valid_reg && p5_beam == beam[BEAM_W-1:0]) begin
          cir_ok_reg[beam] <= eval_cir_ok;
          pir_ok_reg[beam] <= eval_pir_ok;
          cir_spare_reg[beam*SPARE_W+:SPARE_W] <= eval_cir_spare;
          pir_spare_reg[beam*SPARE_W+:SPARE_W] <= eval_pir_spare;
        end else if (dc_valid && dc_beam == beam[BEAM_W-1:0]) begin
          cir_ok_reg[beam] <= dc_cir_covers;
          pir_ok_reg[beam] <= dc_pir_covers;
          cir_spare_reg[beam*SPARE_W+:SPARE_W] <= dc_cir_covers ?
              dc_cir_left[SPARE_W-1:0] : {SPARE_W{1'b0}};
          pir_spare_reg[beam*SPARE_W+:SPARE_W] <= dc_pir_covers ?
              dc_pir_left[SPARE_W-1:0] : {SPARE_W{1'b0}};
        end
      end
      for (beam = 0; beam < NUM_BEAMS; beam = beam + 1) begin
        if (commit_pulse && written_reg[beam]) begin
          cir_ok_reg[beam] <= 1'b0;
          pir_ok_reg[beam] <= 1'b0;
          cir_spare_reg[beam*SPARE_W+:SPARE_W] <= {SPARE_W{1'b0}};
          pir_spare_reg[beam*SPARE_W+:SPARE_W] <= {SPARE_W{1'b0}};
        end
      end
    end
  end

  // Committed bytes: a decision adds its length, a close removes what was not
  // sent, and the charge removes what was sent as it reaches the bucket.
  // Register every change with its beam split into two one-hot parts, and add
  // it a cycle later. A full decode per beam would cost 32 flops a change, and
  // an encoded beam left the decode and the sum too long for one cycle. The
  // check of stage 4 adds the changes still waiting here for its beam.
  reg [HIGH_BEAMS-1:0] dc_high;
  reg [ LOW_BEAMS-1:0] dc_low;
  reg [HIGH_BEAMS-1:0] sc_high;
  reg [ LOW_BEAMS-1:0] sc_low;
  reg [HIGH_BEAMS-1:0] p5_high;
  reg [ LOW_BEAMS-1:0] p5_low;

  always @(*) begin
    dc_high = {HIGH_BEAMS{1'b0}};
    dc_low  = {LOW_BEAMS{1'b0}};
    sc_high = {HIGH_BEAMS{1'b0}};
    sc_low  = {LOW_BEAMS{1'b0}};
    p5_high = {HIGH_BEAMS{1'b0}};
    p5_low  = {LOW_BEAMS{1'b0}};
    for (beam = 0; beam < NUM_BEAMS; beam = beam + 1) begin
      if (dc_beam == beam[BEAM_W-1:0]) begin
        dc_high[beam/LOW_BEAMS] = 1'b1;
        dc_low[beam%LOW_BEAMS]  = 1'b1;
      end
      if (sc_beam == beam[BEAM_W-1:0]) begin
        sc_high[beam/LOW_BEAMS] = 1'b1;
        sc_low[beam%LOW_BEAMS]  = 1'b1;
      end
      if (p5_beam == beam[BEAM_W-1:0]) begin
        p5_high[beam/LOW_BEAMS] = 1'b1;
        p5_low[beam%LOW_BEAMS]  = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || dp_rst) begin
      change_dc_high_reg   <= {HIGH_BEAMS{1'b0}};
      change_sc_high_reg   <= {HIGH_BEAMS{1'b0}};
      change_drop_high_reg <= {HIGH_BEAMS{1'b0}};
    end else begin
      change_dc_high_reg   <= dc_valid ? dc_high : {HIGH_BEAMS{1'b0}};
      change_sc_high_reg   <= sc_valid ? sc_high : {HIGH_BEAMS{1'b0}};
      change_drop_high_reg <= p5_valid_reg && p5_owes_reg ? p5_high : {HIGH_BEAMS{1'b0}};
    end
  end

  always @(posedge clk) begin
    change_dc_low_reg    <= dc_low;
    change_sc_low_reg    <= sc_low;
    change_drop_low_reg  <= p5_low;
    change_dc_length_reg <= {{(OWED_W - LEN_W) {1'b0}}, dc_length};
    change_unsent_reg    <= {{(OWED_W - LEN_W) {1'b0}}, sc_length - sc_sent};
    change_charge_reg    <= {{(OWED_W - CHARGE_W) {1'b0}}, p5_charge};
  end

  genvar owed_beam;
  generate
    for (owed_beam = 0; owed_beam < NUM_BEAMS; owed_beam = owed_beam + 1) begin : g_owed
      localparam HIGH = owed_beam / LOW_BEAMS;
      localparam LOW = owed_beam % LOW_BEAMS;
      wire dc_hit = change_dc_high_reg[HIGH] && change_dc_low_reg[LOW];
      wire sc_hit = change_sc_high_reg[HIGH] && change_sc_low_reg[LOW];
      wire drop_hit = change_drop_high_reg[HIGH] && change_drop_low_reg[LOW];

      always @(posedge clk) begin
        if (!rst_n || dp_rst) begin
          owed_reg[owed_beam*OWED_W+:OWED_W] <= {OWED_W{1'b0}};
        end else begin
          owed_reg[owed_beam*OWED_W+:OWED_W] <= owed_reg[owed_beam*OWED_W+:OWED_W] +
              (dc_hit ? change_dc_length_reg : {OWED_W{1'b0}}) -
              (sc_hit ? change_unsent_reg : {OWED_W{1'b0}}) -
              (drop_hit ? change_charge_reg : {OWED_W{1'b0}});
        end
      end
    end
  endgenerate

  // Ask for a prompt check of every decided beam, ahead of the sweep, and of
  // every beam after a commit, so that new parameters reach the bits within a
  // pass of rechecks and not after the synchronizing sweep
  always @(posedge clk) begin
    if (!rst_n || dp_rst) begin
      recheck_reg <= {NUM_BEAMS{1'b0}};
    end else if (commit_pulse) begin
      recheck_reg <= {NUM_BEAMS{1'b1}};
    end else begin
      for (beam = 0; beam < NUM_BEAMS; beam = beam + 1) begin
        if (dc_valid && dc_beam == beam[BEAM_W-1:0]) begin
          recheck_reg[beam] <= 1'b1;
        end else if ((issue_recheck && recheck_beam == beam[BEAM_W-1:0]) ||
                     (issue_changed && changed_beam == beam[BEAM_W-1:0])) begin
          recheck_reg[beam] <= 1'b0;
        end
      end
    end
  end

  // Sweep every beam in turn. A commit restarts the sweep at beam 0, and the
  // banks are synchronized when its pass has visited the last beam.
  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_reg <= {BEAM_W{1'b0}};
      sync_reg  <= 1'b0;
    end else begin
      if (commit_pulse) begin
        sweep_reg <= {BEAM_W{1'b0}};
        sync_reg  <= 1'b1;
      end else begin
        if (sweep_visit) begin
          sweep_reg <= sweep_reg + 1'b1;
        end
        if (sweep_visit && (&sweep_reg)) begin
          sync_reg <= 1'b0;
        end
      end
    end
  end

  reg sync_tail_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sync_tail_reg <= 1'b0;
    end else if (commit_pulse) begin
      sync_tail_reg <= 1'b1;
    end else if (p5_valid_reg && p5_sync_last) begin
      sync_tail_reg <= 1'b0;
    end
  end

  assign sync_busy = sync_tail_reg;

  // Answer the host: parameters at once, tokens from stage 1
  reg host_done_reg;
  reg host_busy_reg;
  reg host_read_reg;
  reg [1:0] host_field_reg;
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
  wire [RATE_W-1:0] shadow_field = shadow_half[host_field_reg*RATE_W+:RATE_W];
  wire [TOKEN_W-1:0] stored_tokens = host_field_reg[0] ? bucket_rdata[2*TOKEN_W-1:TOKEN_W] :
      bucket_rdata[TOKEN_W-1:0];

  assign host_done = host_done_reg;
  assign host_busy = host_busy_reg;
  assign host_data = host_tokens_reg ? stored_tokens :
      host_read_reg ? {{(TOKEN_W - RATE_W) {1'b0}}, shadow_field} : {TOKEN_W{1'b0}};

  assign cir_ok = cir_ok_reg;
  assign pir_ok = pir_ok_reg;

endmodule
