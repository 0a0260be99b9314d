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
  localparam LOG_DEPTH = 16;
  localparam LOG_COUNT_W = 5;
  localparam KNOWN = 4;
  localparam QR_DEPTH = 4;
  localparam QUIET_W = 8;
  localparam [QUIET_W-1:0] QUIET_LAST = {QUIET_W{1'b1}};
  localparam [31:0] COUNT_MAX = 32'hFFFF_FFFF;
  localparam [BUF_W+1:0] TOTAL_BUFFERS = 1 << BUF_W;

  // Log sources, in order of priority
  localparam SOURCES = 8;
  localparam SRC_FATAL = 0;
  localparam SRC_AUDIT = 1;
  localparam SRC_READ = 2;
  localparam SRC_DEC = 3;
  localparam SRC_WALK = 4;
  localparam SRC_LINK = 5;
  localparam SRC_RECORD = 6;
  localparam SRC_ENTRY = 7;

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

  // Pending log entries, one per source
  reg [SOURCES-1:0] pend_valid_reg;
  reg [ENTRY_W-1:0] pend_entry_reg[0:SOURCES-1];
  wire [SOURCES-1:0] pend_take;

  // Scrub sequencers
  reg [BUF_W-1:0] link_index_reg;
  reg [REC_W-1:0] record_index_reg;
  reg [ENT_W-1:0] entry_index_reg;
  reg link_wait_reg;
  reg record_wait_reg;
  reg entry_wait_reg;

  wire scrub_run = cfg_scrub_en && init_done && !dp_rst;

  // Hold a new request while the last result of the same RAM waits for the log
  assign link_sc_req_valid = scrub_run && !link_wait_reg && !pend_valid_reg[SRC_LINK];
  assign record_sc_req_valid = scrub_run && !record_wait_reg && !pend_valid_reg[SRC_RECORD];
  assign entry_sc_req_valid = scrub_run && !entry_wait_reg && !pend_valid_reg[SRC_ENTRY];
  assign link_sc_req_index = link_index_reg;
  assign record_sc_req_index = record_index_reg;
  assign entry_sc_req_index = entry_index_reg;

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
  assign audit_held = {16'd0, audit_held_reg};

  // Collect log entries
  wire [SOURCES-1:0] event_valid;
  wire [ENTRY_W-1:0] event_entry[0:SOURCES-1];

  assign event_valid[SRC_FATAL] = |fatal_rise;
  assign event_entry[SRC_FATAL] = {fatal_ram, `MTM_ERR_KIND_FATAL, {INDEX_W{1'b0}}};
  assign event_valid[SRC_AUDIT] = audit_now && audit_bad;
  assign event_entry[SRC_AUDIT] = {`MTM_ERR_RAM_AUDIT, `MTM_ERR_KIND_AUDIT, {INDEX_W{1'b0}}};
  assign event_valid[SRC_READ] = read_error_valid || entry_error_valid;
  assign event_entry[SRC_READ] = read_error_valid ?
      {read_error_ram, `MTM_ERR_KIND_UNCORRECTABLE, read_error_index} :
      {`MTM_ERR_RAM_ENTRY, `MTM_ERR_KIND_UNCORRECTABLE, widen({{(INDEX_W - ENT_W) {1'b0}}, entry_error_index})};
  assign event_valid[SRC_DEC] = dec_error_valid;
  assign event_entry[SRC_DEC] = {
    `MTM_ERR_RAM_RECORD, `MTM_ERR_KIND_UNCORRECTABLE, widen({{(INDEX_W - REC_W) {1'b0}}, dec_error_record})
  };
  assign event_valid[SRC_WALK] = walk_error_valid;
  assign event_entry[SRC_WALK] = {
    `MTM_ERR_RAM_LINK, `MTM_ERR_KIND_UNCORRECTABLE, widen({{(INDEX_W - BUF_W) {1'b0}}, walk_error_buffer})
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

  // Hold each source's entry until the log takes it. A datapath event that finds its
  // slot full is lost and counts as a log overflow.
  wire [SOURCES-1:0] event_lost = event_valid & pend_valid_reg & ~pend_take;

  genvar source;
  generate
    for (source = 0; source < SOURCES; source = source + 1) begin : g_pending
      always @(posedge clk) begin
        if (!local_rst_n) begin
          pend_valid_reg[source] <= 1'b0;
        end else if (event_valid[source] && (!pend_valid_reg[source] || pend_take[source])) begin
          pend_valid_reg[source] <= 1'b1;
        end else if (pend_take[source]) begin
          pend_valid_reg[source] <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (event_valid[source] && (!pend_valid_reg[source] || pend_take[source])) begin
          pend_entry_reg[source] <= event_entry[source];
        end
      end
    end
  endgenerate

  // Take the first pending entry
  reg [SOURCES-1:0] first;
  integer pick;

  always @(*) begin
    first = {SOURCES{1'b0}};
    for (pick = SOURCES - 1; pick >= 0; pick = pick - 1) begin
      if (pend_valid_reg[pick]) begin
        first = {{(SOURCES - 1) {1'b0}}, 1'b1} << pick;
      end
    end
  end

  assign pend_take = first;

  reg [ENTRY_W-1:0] picked;
  integer choose;

  always @(*) begin
    picked = {ENTRY_W{1'b0}};
    for (choose = 0; choose < SOURCES; choose = choose + 1) begin
      if (first[choose]) begin
        picked = pend_entry_reg[choose];
      end
    end
  end

  wire picked_valid = |first;
  wire [RAM_W-1:0] picked_ram = picked[ENTRY_W-1-:RAM_W];
  wire [KIND_W-1:0] picked_kind = picked[INDEX_W+:KIND_W];
  wire [INDEX_W-1:0] picked_index = picked[INDEX_W-1:0];
  wire picked_double = (picked_kind == `MTM_ERR_KIND_UNCORRECTABLE);
  wire picked_single = (picked_kind == `MTM_ERR_KIND_CORRECTED);

  // Report an uncorrectable word once, by a list of the last few reported
  reg [KNOWN-1:0] known_valid_reg;
  reg [RAM_W+INDEX_W-1:0] known_word_reg[0:KNOWN-1];
  reg [1:0] known_next_reg;
  reg [KNOWN-1:0] known_hit;
  integer slot;

  always @(*) begin
    for (slot = 0; slot < KNOWN; slot = slot + 1) begin
      known_hit[slot] = known_valid_reg[slot] &&
          (known_word_reg[slot] == {picked_ram, picked_index});
    end
  end

  wire repeat_word = picked_double && (|known_hit);
  wire log_write = picked_valid && !repeat_word;

  always @(posedge clk) begin
    if (!local_rst_n) begin
      known_valid_reg <= {KNOWN{1'b0}};
      known_next_reg  <= 2'd0;
    end else if (log_write && picked_double) begin
      known_valid_reg[known_next_reg] <= 1'b1;
      known_next_reg                  <= known_next_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (log_write && picked_double) begin
      known_word_reg[known_next_reg] <= {picked_ram, picked_index};
    end
  end

  // Keep the error log
  wire log_space;
  wire log_valid;
  wire [ENTRY_W-1:0] log_entry;
  wire [LOG_COUNT_W-1:0] log_count;
  wire log_pop = errlog_pop && log_valid;
  reg overflow_reg;

  mtm_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(LOG_DEPTH)
  ) u_log (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(log_write),
      .s_ready(log_space),
      .s_data (picked),
      .m_valid(log_valid),
      .m_ready(log_pop),
      .m_data (log_entry),
      .count  (log_count)
  );

  wire log_lost = (log_write && !log_space) || (|event_lost);

  always @(posedge clk) begin
    if (!rst_n) begin
      overflow_reg <= 1'b0;
    end else if (log_lost) begin
      overflow_reg <= 1'b1;
    end else if (errlog_pop && !log_valid) begin
      overflow_reg <= 1'b0;
    end
  end

  assign errlog_head = log_valid ? {
    1'b1,
    1'b0,
    log_entry[ENTRY_W-1-:RAM_W],
    2'b00,
    log_entry[INDEX_W+:KIND_W],
    8'd0,
    log_entry[INDEX_W-1:0]
  } : 32'd0;
  assign errlog_count = log_count;
  assign errlog_overflow = overflow_reg;

  // Count corrected and uncorrectable words, saturating
  reg [31:0] corrected_reg;
  reg [31:0] uncorrectable_reg;
  wire count_single = log_write && picked_single && (picked_ram != `MTM_ERR_RAM_AUDIT);
  wire count_double = log_write && picked_double;

  always @(posedge clk) begin
    if (!rst_n) begin
      corrected_reg     <= 32'd0;
      uncorrectable_reg <= 32'd0;
    end else begin
      if (count_single && corrected_reg != COUNT_MAX) begin
        corrected_reg <= corrected_reg + 1'b1;
      end
      if (count_double && uncorrectable_reg != COUNT_MAX) begin
        uncorrectable_reg <= uncorrectable_reg + 1'b1;
      end
    end
  end

  assign scrub_corrected = corrected_reg;
  assign scrub_uncorrectable = uncorrectable_reg;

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
      irq_single_reg   <= count_single;
      irq_double_reg   <= count_double;
      irq_log_reg      <= log_write && log_space;
      irq_overflow_reg <= log_lost;
      irq_audit_reg    <= audit_now && audit_bad;
    end
  end

  assign irq_ecc_single = irq_single_reg;
  assign irq_ecc_double = irq_double_reg;
  assign irq_errlog = irq_log_reg;
  assign irq_errlog_overflow = irq_overflow_reg;
  assign irq_audit = irq_audit_reg;

  // Pass quarantine requests to the queue manager in order. The decrement's request
  // waits a cycle when both come at once.
  reg dec_hold_reg;
  reg [QUEUE_W-1:0] dec_hold_queue_reg;
  wire qr_space;
  wire [2:0] qr_fill;
  wire qr_push_read = read_error_valid;
  wire qr_push_dec = !read_error_valid && (dec_hold_reg || dec_error_valid);
  wire [QUEUE_W-1:0] qr_push_queue = read_error_valid ? read_error_queue :
      dec_hold_reg ? dec_hold_queue_reg : dec_error_queue;

  always @(posedge clk) begin
    if (!local_rst_n) begin
      dec_hold_reg <= 1'b0;
    end else if (read_error_valid && dec_error_valid) begin
      dec_hold_reg <= 1'b1;
    end else if (qr_push_dec && dec_hold_reg) begin
      dec_hold_reg <= dec_error_valid;
    end
  end

  always @(posedge clk) begin
    if (dec_error_valid && (read_error_valid || dec_hold_reg)) begin
      dec_hold_queue_reg <= dec_error_queue;
    end
  end

  mtm_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(QR_DEPTH)
  ) u_quarantine (
      .clk    (clk),
      .rst_n  (local_rst_n),
      .s_valid(qr_push_read || qr_push_dec),
      .s_ready(qr_space),
      .s_data (qr_push_queue),
      .m_valid(qr_valid),
      .m_ready(qr_ready),
      .m_data (qr_queue),
      .count  (qr_fill)
  );

  wire unused_ok = &{1'b0, qr_space, qr_fill, audit_sum[BUF_W+1]};

endmodule
