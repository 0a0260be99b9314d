// Malaga-TM integrity unit

`include "mtm_defs.vh"

module mtm_integ #(
    parameter QUEUE_W = `MTM_QUEUE_W,
    parameter BUF_W   = `MTM_BUF_W,
    parameter REC_W   = `MTM_REC_W,
    parameter ENT_W   = `MTM_ENT_W
) (
    input wire clk,
    input wire rst_n,
    input wire dp_rst,
    input wire init_done,
    input wire cfg_scrub_en,
    input wire cfg_audit_en,

    output wire             link_sc_req_valid,
    input  wire             link_sc_req_ready,
    output wire [BUF_W-1:0] link_sc_req_index,
    input  wire             link_sc_rsp_valid,
    input  wire             link_sc_rsp_single,
    input  wire             link_sc_rsp_double,

    output wire             record_sc_req_valid,
    input  wire             record_sc_req_ready,
    output wire [REC_W-1:0] record_sc_req_index,
    input  wire             record_sc_rsp_valid,
    input  wire             record_sc_rsp_single,
    input  wire             record_sc_rsp_double,

    output wire             entry_sc_req_valid,
    input  wire             entry_sc_req_ready,
    output wire [ENT_W-1:0] entry_sc_req_index,
    input  wire             entry_sc_rsp_valid,
    input  wire             entry_sc_rsp_single,
    input  wire             entry_sc_rsp_double,

    input wire                      read_error_valid,
    input wire [`MTM_ERR_RAM_W-1:0] read_error_ram,
    input wire [              15:0] read_error_index,
    input wire [       QUEUE_W-1:0] read_error_queue,
    input wire                      dec_error_valid,
    input wire [         REC_W-1:0] dec_error_record,
    input wire [       QUEUE_W-1:0] dec_error_queue,
    input wire                      entry_error_valid,
    input wire [         ENT_W-1:0] entry_error_index,
    input wire                      walk_error_valid,
    input wire [         BUF_W-1:0] walk_error_buffer,
    input wire [               2:0] fatal_vec,

    output wire               qr_valid,
    input  wire               qr_ready,
    output wire [QUEUE_W-1:0] qr_queue,

    input wire           quiet,
    input wire [BUF_W:0] free_count,
    input wire [BUF_W:0] held_count,

    output wire [31:0] errlog_head,
    output wire [ 4:0] errlog_count,
    output wire        errlog_overflow,
    input  wire        errlog_pop,
    output wire [31:0] scrub_corrected,
    output wire [31:0] scrub_uncorrectable,
    output wire [31:0] audit_status,
    output wire [31:0] audit_held,

    output wire irq_ecc_single,
    output wire irq_ecc_double,
    output wire irq_errlog,
    output wire irq_errlog_overflow,
    output wire irq_audit
);

  localparam RAM_W = `MTM_ERR_RAM_W;
  localparam KIND_W = `MTM_ERR_KIND_W;
  localparam INDEX_W = 16;
  localparam ENTRY_W = RAM_W + KIND_W + INDEX_W;
  localparam WORD_W = RAM_W + INDEX_W;
  localparam LOG_DEPTH = 16;
  localparam LOG_PTR_W = 4;
  localparam LOG_COUNT_W = 5;
  localparam KNOWN = 4;
  localparam QUIET_W = 8;
  localparam [QUIET_W-1:0] QUIET_LAST = {QUIET_W{1'b1}};
  localparam [31:0] COUNT_MAX = 32'hFFFF_FFFF;
  localparam [BUF_W+1:0] TOTAL_BUFFERS = 1 << BUF_W;
  localparam NUM_QUEUES = 1 << QUEUE_W;
  localparam LOW_W = QUEUE_W / 2;
  localparam HIGH_W = QUEUE_W - LOW_W;
  localparam GROUPS = 1 << HIGH_W;
  localparam GROUP_SIZE = 1 << LOW_W;

  // Log sources, in the order in which the entries of one cycle are logged
  localparam SOURCES = 9;
  localparam SOURCE_COUNT_W = 4;
  localparam SRC_FATAL = 0;
  localparam SRC_AUDIT = 1;
  localparam SRC_READ = 2;
  localparam SRC_QUEUE = 3;
  localparam SRC_DEC = 4;
  localparam SRC_WALK = 5;
  localparam SRC_LINK = 6;
  localparam SRC_RECORD = 7;
  localparam SRC_ENTRY = 8;

  wire local_rst_n = rst_n && !dp_rst;

  // Widen a word index to the log's field
  function [INDEX_W-1:0] widen;
    input [INDEX_W-1:0] index;
    begin
      widen = index;
    end
  endfunction

  // Fit a buffer count into a 16-bit register field
  function [15:0] count16;
    input [BUF_W:0] count;
    integer bit_index;
    begin
      count16 = 16'd0;
      for (bit_index = 0; bit_index <= BUF_W && bit_index < 16; bit_index = bit_index + 1) begin
        count16[bit_index] = count[bit_index];
      end
    end
  endfunction

  // Count the set bits of a source vector
  function [SOURCE_COUNT_W-1:0] ones;
    input [SOURCES-1:0] bits;
    integer bit_index;
    begin
      ones = {SOURCE_COUNT_W{1'b0}};
      for (bit_index = 0; bit_index < SOURCES; bit_index = bit_index + 1) begin
        ones = ones + {{(SOURCE_COUNT_W - 1) {1'b0}}, bits[bit_index]};
      end
    end
  endfunction

  // Scrub sequencers
  reg [BUF_W-1:0] link_index_reg;
  reg [REC_W-1:0] record_index_reg;
  reg [ENT_W-1:0] entry_index_reg;
  reg link_wait_reg;
  reg record_wait_reg;
  reg entry_wait_reg;

  wire scrub_run = cfg_scrub_en && init_done && !dp_rst;

  assign link_sc_req_valid   = scrub_run && !link_wait_reg;
  assign record_sc_req_valid = scrub_run && !record_wait_reg;
  assign entry_sc_req_valid  = scrub_run && !entry_wait_reg;
  assign link_sc_req_index   = link_index_reg;
  assign record_sc_req_index = record_index_reg;
  assign entry_sc_req_index  = entry_index_reg;

  always @(posedge clk) begin
    if (!local_rst_n) begin
      link_index_reg   <= {BUF_W{1'b0}};
      record_index_reg <= {REC_W{1'b0}};
      entry_index_reg  <= {ENT_W{1'b0}};
      link_wait_reg    <= 1'b0;
      record_wait_reg  <= 1'b0;
      entry_wait_reg   <= 1'b0;
    end else begin
      if (link_sc_req_valid && link_sc_req_ready) begin
        link_wait_reg <= 1'b1;
      end else if (link_sc_rsp_valid) begin
        link_wait_reg  <= 1'b0;
        link_index_reg <= link_index_reg + 1'b1;
      end
      if (record_sc_req_valid && record_sc_req_ready) begin
        record_wait_reg <= 1'b1;
      end else if (record_sc_rsp_valid) begin
        record_wait_reg  <= 1'b0;
        record_index_reg <= record_index_reg + 1'b1;
      end
      if (entry_sc_req_valid && entry_sc_req_ready) begin
        entry_wait_reg <= 1'b1;
      end else if (entry_sc_rsp_valid) begin
        entry_wait_reg  <= 1'b0;
        entry_index_reg <= entry_index_reg + 1'b1;
      end
    end
  end

  // Notice the rise of each fatal flag, one a cycle
  reg [2:0] fatal_seen_reg;
  wire [2:0] fatal_rise = fatal_vec & ~fatal_seen_reg;
  wire [2:0] fatal_first = fatal_rise & (~fatal_rise + 1'b1);
  wire [RAM_W-1:0] fatal_ram = fatal_first[0] ? `MTM_ERR_RAM_LINK :
      fatal_first[1] ? `MTM_ERR_RAM_RECORD : `MTM_ERR_RAM_ENTRY;

  always @(posedge clk) begin
    if (!local_rst_n) begin
      fatal_seen_reg <= 3'b000;
    end else begin
      fatal_seen_reg <= fatal_seen_reg | fatal_first;
    end
  end

  // Leak audit in a quiet window
  reg [QUIET_W-1:0] quiet_count_reg;
  reg audited_reg;
  reg [15:0] audit_free_reg;
  reg [15:0] audit_held_reg;
  reg audit_done_reg;
  reg audit_mismatch_reg;

  wire audit_now = cfg_audit_en && init_done && quiet && !audited_reg &&
      (quiet_count_reg == QUIET_LAST);
  wire [BUF_W+1:0] audit_sum = {1'b0, free_count} + {1'b0, held_count};
  wire audit_bad = (audit_sum != TOTAL_BUFFERS);

  always @(posedge clk) begin
    if (!local_rst_n) begin
      quiet_count_reg    <= {QUIET_W{1'b0}};
      audited_reg        <= 1'b0;
      audit_free_reg     <= 16'd0;
      audit_held_reg     <= 16'd0;
      audit_done_reg     <= 1'b0;
      audit_mismatch_reg <= 1'b0;
    end else begin
      if (!quiet) begin
        quiet_count_reg <= {QUIET_W{1'b0}};
        audited_reg     <= 1'b0;
      end else if (quiet_count_reg != QUIET_LAST) begin
        quiet_count_reg <= quiet_count_reg + 1'b1;
      end
      if (audit_now) begin
        audited_reg        <= 1'b1;
        audit_free_reg     <= count16(free_count);
        audit_held_reg     <= count16(held_count);
        audit_done_reg     <= 1'b1;
        audit_mismatch_reg <= audit_bad;
      end
    end
  end

  assign audit_status = {audit_done_reg, audit_mismatch_reg, 14'd0, audit_free_reg};
  assign audit_held   = {16'd0, audit_held_reg};

  // Collect the events of the cycle
  wire [SOURCES-1:0] event_valid;
  wire [ENTRY_W-1:0] event_entry [0:SOURCES-1];

  assign event_valid[SRC_FATAL] = |fatal_rise;
  assign event_entry[SRC_FATAL] = {fatal_ram, `MTM_ERR_KIND_FATAL, {INDEX_W{1'b0}}};
  assign event_valid[SRC_AUDIT] = audit_now && audit_bad;
  assign event_entry[SRC_AUDIT] = {`MTM_ERR_RAM_AUDIT, `MTM_ERR_KIND_AUDIT, {INDEX_W{1'b0}}};
  assign event_valid[SRC_READ] = read_error_valid;
  assign event_entry[SRC_READ] = {read_error_ram, `MTM_ERR_KIND_UNCORRECTABLE, read_error_index};
  assign event_valid[SRC_QUEUE] = entry_error_valid;
  assign event_entry[SRC_QUEUE] = {
    `MTM_ERR_RAM_ENTRY,
    `MTM_ERR_KIND_UNCORRECTABLE,
    widen({{(INDEX_W - ENT_W) {1'b0}}, entry_error_index})
  };
  assign event_valid[SRC_DEC] = dec_error_valid;
  assign event_entry[SRC_DEC] = {
    `MTM_ERR_RAM_RECORD,
    `MTM_ERR_KIND_UNCORRECTABLE,
    widen({{(INDEX_W - REC_W) {1'b0}}, dec_error_record})
  };
  assign event_valid[SRC_WALK] = walk_error_valid;
  assign event_entry[SRC_WALK] = {
    `MTM_ERR_RAM_LINK,
    `MTM_ERR_KIND_UNCORRECTABLE,
    widen({{(INDEX_W - BUF_W) {1'b0}}, walk_error_buffer})
  };
  assign event_valid[SRC_LINK] = link_sc_rsp_valid && (link_sc_rsp_single || link_sc_rsp_double);
  assign event_entry[SRC_LINK] = {
    `MTM_ERR_RAM_LINK,
    link_sc_rsp_double ? `MTM_ERR_KIND_UNCORRECTABLE : `MTM_ERR_KIND_CORRECTED,
    widen({{(INDEX_W - BUF_W) {1'b0}}, link_index_reg})
  };
  assign event_valid[SRC_RECORD] = record_sc_rsp_valid &&
      (record_sc_rsp_single || record_sc_rsp_double);
  assign event_entry[SRC_RECORD] = {
    `MTM_ERR_RAM_RECORD,
    record_sc_rsp_double ? `MTM_ERR_KIND_UNCORRECTABLE : `MTM_ERR_KIND_CORRECTED,
    widen({{(INDEX_W - REC_W) {1'b0}}, record_index_reg})
  };
  assign event_valid[SRC_ENTRY] = entry_sc_rsp_valid &&
      (entry_sc_rsp_single || entry_sc_rsp_double);
  assign event_entry[SRC_ENTRY] = {
    `MTM_ERR_RAM_ENTRY,
    entry_sc_rsp_double ? `MTM_ERR_KIND_UNCORRECTABLE : `MTM_ERR_KIND_CORRECTED,
    widen({{(INDEX_W - ENT_W) {1'b0}}, entry_index_reg})
  };

  // Register every event, so that the log sees flops only
  reg [SOURCES-1:0] stage_valid_reg;
  reg [SOURCES-1:0] stage_keep_reg;
  reg [ENTRY_W-1:0] stage_entry_reg [0:SOURCES-1];
  reg [SOURCES-1:0] event_double;
  reg [SOURCES-1:0] event_repeat;

  always @(posedge clk) begin
    if (!local_rst_n) begin
      stage_valid_reg <= {SOURCES{1'b0}};
      stage_keep_reg  <= {SOURCES{1'b0}};
    end else begin
      stage_valid_reg <= event_valid;
      stage_keep_reg  <= event_valid & ~(event_double & event_repeat);
    end
  end

  genvar source;
  generate
    for (source = 0; source < SOURCES; source = source + 1) begin : g_stage
      always @(posedge clk) begin
        if (event_valid[source]) begin
          stage_entry_reg[source] <= event_entry[source];
        end
      end
    end
  endgenerate

  // Classify the staged entries
  reg [SOURCES-1:0] stage_double;
  reg [SOURCES-1:0] stage_single;
  integer check;

  always @(*) begin
    for (check = 0; check < SOURCES; check = check + 1) begin
      stage_double[check] = stage_valid_reg[check] &&
          (stage_entry_reg[check][INDEX_W+:KIND_W] == `MTM_ERR_KIND_UNCORRECTABLE);
      stage_single[check] = stage_valid_reg[check] &&
          (stage_entry_reg[check][INDEX_W+:KIND_W] == `MTM_ERR_KIND_CORRECTED);
    end
  end

  wire [SOURCES-1:0] keep = stage_keep_reg;
  wire [SOURCES-1:0] keep_double = keep & stage_double;

  // Report an uncorrectable word once, by a list of the last few reported. New words
  // enter it in log order.
  reg [KNOWN-1:0] known_valid_reg;
  reg [KNOWN*WORD_W-1:0] known_words_reg;
  reg [KNOWN-1:0] known_valid_next;
  reg [KNOWN*WORD_W-1:0] known_words_next;
  integer remember;

  always @(*) begin
    known_valid_next = known_valid_reg;
    known_words_next = known_words_reg;
    for (remember = 0; remember < SOURCES; remember = remember + 1) begin
      if (keep_double[remember]) begin
        known_valid_next = {known_valid_next[KNOWN-2:0], 1'b1};
        known_words_next = {
          known_words_next[(KNOWN-1)*WORD_W-1:0],
          stage_entry_reg[remember][ENTRY_W-1-:RAM_W],
          stage_entry_reg[remember][INDEX_W-1:0]
        };
      end
    end
  end

  always @(posedge clk) begin
    if (!local_rst_n) begin
      known_valid_reg <= {KNOWN{1'b0}};
      known_words_reg <= {(KNOWN * WORD_W) {1'b0}};
    end else begin
      known_valid_reg <= known_valid_next;
      known_words_reg <= known_words_next;
    end
  end

  // Compare each event with the reported words as the list will stand once the event is
  // staged, and register whether it is kept. The compare and the ordering do not fit
  // in one cycle with ideal wires.
  integer incoming;
  integer slot;
  integer earlier;

  always @(*) begin
    for (incoming = 0; incoming < SOURCES; incoming = incoming + 1) begin
      event_double[incoming] = event_valid[incoming] &&
          (event_entry[incoming][INDEX_W+:KIND_W] == `MTM_ERR_KIND_UNCORRECTABLE);
      event_repeat[incoming] = 1'b0;
      for (slot = 0; slot < KNOWN; slot = slot + 1) begin
        if (known_valid_next[slot] &&
            (known_words_next[slot*WORD_W+:WORD_W] == {
              event_entry[incoming][ENTRY_W-1-:RAM_W], event_entry[incoming][INDEX_W-1:0]
            })) begin
          event_repeat[incoming] = 1'b1;
        end
      end

      // Two sources can meet one word in the same cycle
      for (earlier = 0; earlier < incoming; earlier = earlier + 1) begin
        if (event_double[earlier] &&
            (event_entry[earlier][ENTRY_W-1-:RAM_W] == event_entry[incoming][ENTRY_W-1-:RAM_W]) &&
            (event_entry[earlier][INDEX_W-1:0] == event_entry[incoming][INDEX_W-1:0])) begin
          event_repeat[incoming] = 1'b1;
        end
      end
    end
  end

  // Line up the kept entries of the cycle in log order. A chain of shifts through the
  // sources gives each kept entry its rank, one-hot, which is shallower than a count
  // and a compare per source.
  reg [SOURCES*SOURCES-1:0] rank;
  reg [SOURCES-1:0] ahead;
  reg [ENTRY_W-1:0] ordered_entry[0:SOURCES-1];
  integer order;
  integer place;

  always @(*) begin
    ahead = {{(SOURCES - 1) {1'b0}}, 1'b1};
    for (order = 0; order < SOURCES; order = order + 1) begin
      rank[order*SOURCES+:SOURCES] = keep[order] ? ahead : {SOURCES{1'b0}};
      if (keep[order]) begin
        ahead = {ahead[SOURCES-2:0], 1'b0};
      end
    end
    for (place = 0; place < SOURCES; place = place + 1) begin
      ordered_entry[place] = {ENTRY_W{1'b0}};
      for (order = place; order < SOURCES; order = order + 1) begin
        if (rank[order*SOURCES+place]) begin
          ordered_entry[place] = ordered_entry[place] | stage_entry_reg[order];
        end
      end
    end
  end

  wire [SOURCE_COUNT_W-1:0] kept_count = ones(keep);

  // Register the ordered entries and write the log a cycle later, because the ordering
  // and the slot select do not fit in one cycle with ideal wires. The count resets only
  // with rst_n, so that entries caught by a soft reset still reach the log.
  reg [SOURCE_COUNT_W-1:0] ordered_count_reg;
  reg [ENTRY_W-1:0] ordered_entry_reg[0:SOURCES-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      ordered_count_reg <= {SOURCE_COUNT_W{1'b0}};
    end else begin
      ordered_count_reg <= kept_count;
    end
  end

  generate
    for (source = 0; source < SOURCES; source = source + 1) begin : g_ordered
      always @(posedge clk) begin
        if (kept_count > source) begin
          ordered_entry_reg[source] <= ordered_entry[source];
        end
      end
    end
  endgenerate

  // Place the ordered entries in the log while it has room
  reg [ENTRY_W-1:0] log_slot_reg[0:LOG_DEPTH-1];
  reg [LOG_PTR_W-1:0] log_write_ptr_reg;
  reg [LOG_PTR_W-1:0] log_read_ptr_reg;
  reg [LOG_COUNT_W-1:0] log_count_reg;
  reg overflow_reg;

  wire [LOG_COUNT_W-1:0] log_room = LOG_DEPTH[LOG_COUNT_W-1:0] - log_count_reg;
  wire [LOG_COUNT_W-1:0] ordered_count = {
    {(LOG_COUNT_W - SOURCE_COUNT_W) {1'b0}}, ordered_count_reg
  };
  wire log_lost = (ordered_count > log_room);
  wire [LOG_COUNT_W-1:0] log_written_wide = log_lost ? log_room : ordered_count;
  wire [SOURCE_COUNT_W-1:0] log_written = log_written_wide[SOURCE_COUNT_W-1:0];
  wire log_valid = (log_count_reg != {LOG_COUNT_W{1'b0}});
  wire log_pop = errlog_pop && log_valid;

  genvar position;
  generate
    for (position = 0; position < LOG_DEPTH; position = position + 1) begin : g_log
      localparam [LOG_PTR_W-1:0] POSITION = position;
      wire [LOG_PTR_W-1:0] offset = POSITION - log_write_ptr_reg;
      wire slot_write = ({{(LOG_COUNT_W - LOG_PTR_W) {1'b0}}, offset} < log_written_wide);
      reg [ENTRY_W-1:0] slot_entry;
      integer candidate;

      always @(*) begin
        slot_entry = ordered_entry_reg[0];
        for (candidate = 1; candidate < SOURCES; candidate = candidate + 1) begin
          if (offset == candidate[LOG_PTR_W-1:0]) begin
            slot_entry = ordered_entry_reg[candidate];
          end
        end
      end

      always @(posedge clk) begin
        if (slot_write) begin
          log_slot_reg[position] <= slot_entry;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      log_write_ptr_reg <= {LOG_PTR_W{1'b0}};
      log_read_ptr_reg  <= {LOG_PTR_W{1'b0}};
      log_count_reg     <= {LOG_COUNT_W{1'b0}};
      overflow_reg      <= 1'b0;
    end else begin
      log_write_ptr_reg <= log_write_ptr_reg + log_written[LOG_PTR_W-1:0];
      if (log_pop) begin
        log_read_ptr_reg <= log_read_ptr_reg + 1'b1;
      end
      log_count_reg <= log_count_reg + {{(LOG_COUNT_W - SOURCE_COUNT_W) {1'b0}}, log_written} -
          {{(LOG_COUNT_W - 1) {1'b0}}, log_pop};
      if (log_lost) begin
        overflow_reg <= 1'b1;
      end else if (errlog_pop && !log_valid) begin
        overflow_reg <= 1'b0;
      end
    end
  end

  wire [ENTRY_W-1:0] log_entry = log_slot_reg[log_read_ptr_reg];

  assign errlog_head = log_valid ? {
    1'b1,
    1'b0,
    log_entry[ENTRY_W-1-:RAM_W],
    2'b00,
    log_entry[INDEX_W+:KIND_W],
    8'd0,
    log_entry[INDEX_W-1:0]
  } : 32'd0;
  assign errlog_count = log_count_reg;
  assign errlog_overflow = overflow_reg;

  // Count corrected and uncorrectable words, saturating. The steps are registered first.
  // Each counter is kept in two 16-bit pieces, because synthesis of the full top builds a
  // 32-bit sum as a ripple carry that misses 96 MHz with ideal wires. The carry out of the
  // low piece is registered, and the high piece takes its value plus one, held in its own
  // register, in the next cycle. The visible value applies a pending carry through a
  // multiplexer, so it is exact in every cycle. A step of at most 9 cannot carry twice in
  // a row.
  localparam COUNTERS = 2;
  localparam COUNTER_CORRECTED = 0;
  localparam COUNTER_UNCORRECTABLE = 1;
  localparam PIECE_W = 16;
  localparam [PIECE_W-1:0] PIECE_ONE = 1;

  reg [SOURCE_COUNT_W-1:0] step_reg[0:COUNTERS-1];
  reg [PIECE_W-1:0] count_low_reg[0:COUNTERS-1];
  reg [PIECE_W-1:0] count_high_reg[0:COUNTERS-1];
  reg [PIECE_W-1:0] count_high_plus_reg[0:COUNTERS-1];
  reg [COUNTERS-1:0] count_carry_reg;
  wire [SOURCE_COUNT_W-1:0] step_next[0:COUNTERS-1];
  wire [31:0] count_value[0:COUNTERS-1];

  assign step_next[COUNTER_CORRECTED] = ones(keep & stage_single);
  assign step_next[COUNTER_UNCORRECTABLE] = ones(keep_double);

  genvar counter;
  generate
    for (counter = 0; counter < COUNTERS; counter = counter + 1) begin : g_count
      wire [PIECE_W:0] low_sum = {1'b0, count_low_reg[counter]} +
          {{(PIECE_W + 1 - SOURCE_COUNT_W) {1'b0}}, step_reg[counter]};
      wire full = count_carry_reg[counter] && (&count_high_reg[counter]);

      assign count_value[counter] = full ? COUNT_MAX :
          count_carry_reg[counter] ? {count_high_plus_reg[counter], count_low_reg[counter]} :
          {count_high_reg[counter], count_low_reg[counter]};

      // Hold a saturated counter at all ones, whatever the low piece does meanwhile
      always @(posedge clk) begin
        if (!rst_n) begin
          step_reg[counter]            <= {SOURCE_COUNT_W{1'b0}};
          count_low_reg[counter]       <= {PIECE_W{1'b0}};
          count_high_reg[counter]      <= {PIECE_W{1'b0}};
          count_high_plus_reg[counter] <= PIECE_ONE;
          count_carry_reg[counter]     <= 1'b0;
        end else begin
          step_reg[counter] <= step_next[counter];
          if (full) begin
            count_low_reg[counter]   <= {PIECE_W{1'b1}};
            count_high_reg[counter]  <= {PIECE_W{1'b1}};
            count_carry_reg[counter] <= 1'b0;
          end else begin
            count_low_reg[counter]   <= low_sum[PIECE_W-1:0];
            count_carry_reg[counter] <= low_sum[PIECE_W];
            if (count_carry_reg[counter]) begin
              count_high_reg[counter]      <= count_high_plus_reg[counter];
              count_high_plus_reg[counter] <= count_high_plus_reg[counter] + PIECE_ONE;
            end
          end
        end
      end
    end
  endgenerate

  assign scrub_corrected = count_value[COUNTER_CORRECTED];
  assign scrub_uncorrectable = count_value[COUNTER_UNCORRECTABLE];

  // Raise the interrupt events a cycle later
  reg irq_single_reg;
  reg irq_double_reg;
  reg irq_log_reg;
  reg irq_overflow_reg;
  reg irq_audit_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_single_reg   <= 1'b0;
      irq_double_reg   <= 1'b0;
      irq_log_reg      <= 1'b0;
      irq_overflow_reg <= 1'b0;
      irq_audit_reg    <= 1'b0;
    end else begin
      irq_single_reg   <= |(keep & stage_single);
      irq_double_reg   <= |keep_double;
      irq_log_reg      <= (log_written != {SOURCE_COUNT_W{1'b0}});
      irq_overflow_reg <= log_lost;
      irq_audit_reg    <= audit_now && audit_bad;
    end
  end

  assign irq_ecc_single = irq_single_reg;
  assign irq_ecc_double = irq_double_reg;
  assign irq_errlog = irq_log_reg;
  assign irq_errlog_overflow = irq_overflow_reg;
  assign irq_audit = irq_audit_reg;

  // Keep one quarantine request bit per queue, so that requests for one queue merge
  // and none is ever dropped
  reg [NUM_QUEUES-1:0] quarantine_wait_reg;
  reg qr_valid_reg;
  reg [QUEUE_W-1:0] qr_queue_reg;
  wire [NUM_QUEUES-1:0] read_request = read_error_valid ?
      ({{(NUM_QUEUES - 1) {1'b0}}, 1'b1} << read_error_queue) : {NUM_QUEUES{1'b0}};
  wire [NUM_QUEUES-1:0] dec_request = dec_error_valid ?
      ({{(NUM_QUEUES - 1) {1'b0}}, 1'b1} << dec_error_queue) : {NUM_QUEUES{1'b0}};

  // Find the lowest waiting queue, first its group and then its place in the group, each
  // as a one-hot vector. The bit taken is the product of the two, so that no decoder of
  // the queue number lies on the path back to the request bits.
  localparam FIRST_W = (GROUPS > GROUP_SIZE) ? GROUPS : GROUP_SIZE;

  // Keep the lowest set bit, below which a prefix OR of logarithmic depth finds none
  function [FIRST_W-1:0] lowest_one;
    input [FIRST_W-1:0] bits;
    reg [FIRST_W-1:0] below;
    integer span;
    begin
      below = bits;
      for (span = 1; span < FIRST_W; span = span * 2) begin
        below = below | (below << span);
      end
      lowest_one = bits & ~(below << 1);
    end
  endfunction

  reg [GROUPS-1:0] group_any;
  reg [GROUPS-1:0] group_first;
  reg [GROUP_SIZE-1:0] group_bits;
  reg [GROUP_SIZE-1:0] member_first;
  reg [HIGH_W-1:0] group_pick;
  reg [LOW_W-1:0] member_pick;
  reg [FIRST_W-1:0] first_wide;
  integer group;
  integer member;

  always @(*) begin
    for (group = 0; group < GROUPS; group = group + 1) begin
      group_any[group] = |quarantine_wait_reg[group*GROUP_SIZE+:GROUP_SIZE];
    end
    first_wide = {FIRST_W{1'b0}};
    first_wide[GROUPS-1:0] = group_any;
    first_wide = lowest_one(first_wide);
    group_first = first_wide[GROUPS-1:0];

    group_bits = {GROUP_SIZE{1'b0}};
    group_pick = {HIGH_W{1'b0}};
    for (group = 0; group < GROUPS; group = group + 1) begin
      if (group_first[group]) begin
        group_bits = group_bits | quarantine_wait_reg[group*GROUP_SIZE+:GROUP_SIZE];
        group_pick = group_pick | group[HIGH_W-1:0];
      end
    end

    first_wide = {FIRST_W{1'b0}};
    first_wide[GROUP_SIZE-1:0] = group_bits;
    first_wide = lowest_one(first_wide);
    member_first = first_wide[GROUP_SIZE-1:0];
    member_pick = {LOW_W{1'b0}};
    for (member = 0; member < GROUP_SIZE; member = member + 1) begin
      if (member_first[member]) begin
        member_pick = member_pick | member[LOW_W-1:0];
      end
    end
  end

  wire [QUEUE_W-1:0] wait_pick = {group_pick, member_pick};
  wire wait_any = |group_any;
  wire qr_load = !qr_valid_reg || qr_ready;
  reg [NUM_QUEUES-1:0] wait_taken;
  integer taken_group;
  integer taken_member;

  always @(*) begin
    for (taken_group = 0; taken_group < GROUPS; taken_group = taken_group + 1) begin
      for (taken_member = 0; taken_member < GROUP_SIZE; taken_member = taken_member + 1) begin
        wait_taken[taken_group*GROUP_SIZE+taken_member] = qr_load && group_first[taken_group] &&
            member_first[taken_member];
      end
    end
  end

  always @(posedge clk) begin
    if (!local_rst_n) begin
      quarantine_wait_reg <= {NUM_QUEUES{1'b0}};
      qr_valid_reg        <= 1'b0;
    end else begin
      quarantine_wait_reg <= (quarantine_wait_reg & ~wait_taken) | read_request | dec_request;
      if (qr_load) begin
        qr_valid_reg <= wait_any;
      end
    end
  end

  always @(posedge clk) begin
    if (qr_load) begin
      qr_queue_reg <= wait_pick;
    end
  end

  assign qr_valid = qr_valid_reg;
  assign qr_queue = qr_queue_reg;

  wire unused_ok = &{1'b0, audit_sum[BUF_W+1]};

endmodule
