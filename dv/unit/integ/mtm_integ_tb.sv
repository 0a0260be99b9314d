// Integrity unit test

`include "mtm_defs.vh"

module mtm_integ_tb;

  parameter QUEUE_W = `MTM_QUEUE_W;
  parameter BUF_W = `MTM_BUF_W;
  parameter REC_W = `MTM_REC_W;
  parameter ENT_W = `MTM_ENT_W;
  parameter EVENTS = 4000;

  localparam LOG_DEPTH = 16;
  localparam WATCHDOG_CYCLES = 2000000;
  localparam RAMS = 3;
  localparam HELD = (1 << BUF_W) / 4;

  reg clk = 1'b0;
  always #5 clk = ~clk;

  reg rst_n = 1'b0;
  reg dp_rst = 1'b0;
  reg init_done = 1'b0;
  reg cfg_scrub_en = 1'b0;
  reg cfg_audit_en = 1'b0;

  // Scrub channels, one per RAM
  wire [RAMS-1:0] sc_req_valid;
  reg [RAMS-1:0] sc_req_ready = '0;
  wire [BUF_W-1:0] link_index;
  wire [REC_W-1:0] record_index;
  wire [ENT_W-1:0] entry_index;
  reg [RAMS-1:0] sc_rsp_valid = '0;
  reg [RAMS-1:0] sc_rsp_single = '0;
  reg [RAMS-1:0] sc_rsp_double = '0;

  reg read_error_valid = 1'b0;
  reg [1:0] read_error_ram = '0;
  reg [15:0] read_error_index = '0;
  reg [QUEUE_W-1:0] read_error_queue = '0;
  reg dec_error_valid = 1'b0;
  reg [REC_W-1:0] dec_error_record = '0;
  reg [QUEUE_W-1:0] dec_error_queue = '0;
  reg entry_error_valid = 1'b0;
  reg [ENT_W-1:0] entry_error_index = '0;
  reg walk_error_valid = 1'b0;
  reg [BUF_W-1:0] walk_error_buffer = '0;
  reg [2:0] fatal_vec = '0;

  wire qr_valid;
  reg qr_ready = 1'b0;
  wire [QUEUE_W-1:0] qr_queue;

  reg quiet = 1'b0;
  reg [BUF_W:0] free_count = '0;
  reg [BUF_W:0] held_count = '0;

  wire [31:0] errlog_head;
  wire [4:0] errlog_count;
  wire errlog_overflow;
  reg errlog_pop = 1'b0;
  wire [31:0] scrub_corrected;
  wire [31:0] scrub_uncorrectable;
  wire [31:0] audit_status;
  wire [31:0] audit_held;
  wire irq_ecc_single;
  wire irq_ecc_double;
  wire irq_errlog;
  wire irq_errlog_overflow;
  wire irq_audit;

  mtm_integ #(
      .QUEUE_W(QUEUE_W),
      .BUF_W  (BUF_W),
      .REC_W  (REC_W),
      .ENT_W  (ENT_W)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .dp_rst              (dp_rst),
      .init_done           (init_done),
      .cfg_scrub_en        (cfg_scrub_en),
      .cfg_audit_en        (cfg_audit_en),
      .link_sc_req_valid   (sc_req_valid[0]),
      .link_sc_req_ready   (sc_req_ready[0]),
      .link_sc_req_index   (link_index),
      .link_sc_rsp_valid   (sc_rsp_valid[0]),
      .link_sc_rsp_single  (sc_rsp_single[0]),
      .link_sc_rsp_double  (sc_rsp_double[0]),
      .record_sc_req_valid (sc_req_valid[1]),
      .record_sc_req_ready (sc_req_ready[1]),
      .record_sc_req_index (record_index),
      .record_sc_rsp_valid (sc_rsp_valid[1]),
      .record_sc_rsp_single(sc_rsp_single[1]),
      .record_sc_rsp_double(sc_rsp_double[1]),
      .entry_sc_req_valid  (sc_req_valid[2]),
      .entry_sc_req_ready  (sc_req_ready[2]),
      .entry_sc_req_index  (entry_index),
      .entry_sc_rsp_valid  (sc_rsp_valid[2]),
      .entry_sc_rsp_single (sc_rsp_single[2]),
      .entry_sc_rsp_double (sc_rsp_double[2]),
      .read_error_valid    (read_error_valid),
      .read_error_ram      (read_error_ram),
      .read_error_index    (read_error_index),
      .read_error_queue    (read_error_queue),
      .dec_error_valid     (dec_error_valid),
      .dec_error_record    (dec_error_record),
      .dec_error_queue     (dec_error_queue),
      .entry_error_valid   (entry_error_valid),
      .entry_error_index   (entry_error_index),
      .walk_error_valid    (walk_error_valid),
      .walk_error_buffer   (walk_error_buffer),
      .fatal_vec           (fatal_vec),
      .qr_valid            (qr_valid),
      .qr_ready            (qr_ready),
      .qr_queue            (qr_queue),
      .quiet               (quiet),
      .free_count          (free_count),
      .held_count          (held_count),
      .errlog_head         (errlog_head),
      .errlog_count        (errlog_count),
      .errlog_overflow     (errlog_overflow),
      .errlog_pop          (errlog_pop),
      .scrub_corrected     (scrub_corrected),
      .scrub_uncorrectable (scrub_uncorrectable),
      .audit_status        (audit_status),
      .audit_held          (audit_held),
      .irq_ecc_single      (irq_ecc_single),
      .irq_ecc_double      (irq_ecc_double),
      .irq_errlog          (irq_errlog),
      .irq_errlog_overflow (irq_errlog_overflow),
      .irq_audit           (irq_audit)
  );

  integer errors = 0;
  integer cycle = 0;

  task automatic fail(input string message);
    begin
      $error("cycle %0d: %s", cycle, message);
      errors = errors + 1;
    end
  endtask

  // Expected log entries, and the reference counts
  typedef struct {
    reg [1:0]  ram;
    reg [1:0]  kind;
    reg [15:0] index;
  } entry_t;

  entry_t expected_log[$];
  entry_t known[$];
  longint expected_corrected = 0;
  longint expected_uncorrectable = 0;
  integer expected_lost = 0;
  integer single_pulses = 0;
  integer double_pulses = 0;
  integer log_pulses = 0;
  integer audit_pulses = 0;
  integer expected_audit_pulses = 0;
  bit qr_asked[int];
  bit qr_waiting[int];
  integer scrub_index[RAMS];
  integer scrub_seen[RAMS];
  integer popped = 0;
  bit overflow_expected = 0;

  // Work out what the unit does with one event, in the order it logs them
  // The words of one cycle are checked against the list as it stood before the cycle
  // and against each other
  entry_t known_before[$];
  entry_t known_fresh[$];
  bit cycle_single = 0;
  bit cycle_double = 0;
  integer expected_single_pulses = 0;
  integer expected_double_pulses = 0;

  function automatic bit is_known(input entry_t entry);
    foreach (known_before[i]) begin
      if (known_before[i].ram == entry.ram && known_before[i].index == entry.index) return 1;
    end
    foreach (known_fresh[i]) begin
      if (known_fresh[i].ram == entry.ram && known_fresh[i].index == entry.index) return 1;
    end
    return 0;
  endfunction

  task automatic start_cycle();
    begin
      known_before = known;
      known_fresh.delete();
      cycle_single = 0;
      cycle_double = 0;
    end
  endtask

  task automatic end_cycle();
    begin
      if (cycle_single) expected_single_pulses++;
      if (cycle_double) expected_double_pulses++;
    end
  endtask

  task automatic model_log(input entry_t entry);
    begin
      if (entry.kind == `MTM_ERR_KIND_UNCORRECTABLE) begin
        if (is_known(entry)) return;
        known.push_back(entry);
        known_fresh.push_back(entry);
        if (known.size() > 4) void'(known.pop_front());
      end
      if (expected_log.size() == LOG_DEPTH) begin
        overflow_expected = 1;
        expected_lost = expected_lost + 1;
      end else begin
        expected_log.push_back(entry);
      end
      if (entry.kind == `MTM_ERR_KIND_CORRECTED) begin
        expected_corrected++;
        cycle_single = 1;
      end
      if (entry.kind == `MTM_ERR_KIND_UNCORRECTABLE) begin
        expected_uncorrectable++;
        cycle_double = 1;
      end
    end
  endtask

  // The queue manager takes quarantine requests at random
  integer ready_percent = 100;
  always @(negedge clk) qr_ready <= ($urandom_range(0, 99) < ready_percent);

  // Owners: grant scrub requests at random and answer a few cycles later
  reg [RAMS-1:0] owner_busy = '0;
  integer owner_delay[RAMS];
  integer error_percent = 2;
  integer double_percent = 1;
  integer scrub_indexes[RAMS];
  reg [RAMS-1:0] next_single;
  reg [RAMS-1:0] next_double;

  function automatic integer current_index(input integer ram);
    case (ram)
      0: current_index = link_index;
      1: current_index = record_index;
      default: current_index = entry_index;
    endcase
  endfunction

  always @(negedge clk) begin
    integer ram;
    for (ram = 0; ram < RAMS; ram = ram + 1) begin
      sc_rsp_valid[ram] <= 1'b0;
      if (!rst_n || dp_rst) begin
        owner_busy[ram] <= 1'b0;
        sc_req_ready[ram] <= 1'b0;
      end else if (!owner_busy[ram]) begin
        sc_req_ready[ram] <= ($urandom_range(0, 99) < 60);
      end else begin
        sc_req_ready[ram] <= 1'b0;
      end
    end
  end

  // Checker: follow the handshakes at each edge
  integer ram_at;
  always @(posedge clk) begin
    cycle = cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog");
      $display("TEST FAILED");
      $finish;
    end
    if (rst_n && !dp_rst) begin
      for (ram_at = 0; ram_at < RAMS; ram_at = ram_at + 1) begin
        if (sc_req_valid[ram_at] && sc_req_ready[ram_at]) begin
          if (owner_busy[ram_at]) fail("scrub request while one is outstanding");
          if (current_index(ram_at) != scrub_index[ram_at] % (1 << (ram_at == 0 ? BUF_W :
              ram_at == 1 ? REC_W : ENT_W)))
            fail($sformatf("RAM %0d scrub index %0d, expected %0d", ram_at,
                           current_index(ram_at), scrub_index[ram_at]));
          owner_busy[ram_at] = 1'b1;
          owner_delay[ram_at] = $urandom_range(2, 6);
        end
      end
      if (irq_ecc_single) single_pulses++;
      if (irq_ecc_double) double_pulses++;
      if (irq_errlog) log_pulses++;
      if (irq_audit) audit_pulses++;
      if (qr_valid && qr_ready) begin
        if (!qr_asked.exists(qr_queue)) fail($sformatf("quarantine of queue %0d, never asked",
                                                       qr_queue));
        else qr_waiting.delete(qr_queue);
      end
    end
  end

  // Answer scrub reads after their delay
  always @(negedge clk) begin
    integer ram;
    entry_t entry;
    for (ram = 0; ram < RAMS; ram = ram + 1) begin
      if (owner_busy[ram] && rst_n && !dp_rst) begin
        owner_delay[ram] = owner_delay[ram] - 1;
        if (owner_delay[ram] == 0) begin
          sc_rsp_valid[ram] <= 1'b1;
          sc_rsp_single[ram] <= ($urandom_range(0, 99) < error_percent);
          sc_rsp_double[ram] <= ($urandom_range(0, 999) < double_percent * 10);
          owner_busy[ram] = 1'b0;
        end
      end
    end
  end

  // Pop the log now and then and check the head against the model
  task automatic pop_log();
    entry_t want;
    begin
      @(negedge clk);
      errlog_pop = 1'b1;
      if (errlog_head[31]) begin
        if (expected_log.size() == 0) begin
          fail($sformatf("log entry %h with none expected", errlog_head));
        end else begin
          want = expected_log.pop_front();
          if (errlog_head[29:28] != want.ram || errlog_head[25:24] != want.kind ||
              errlog_head[15:0] != want.index)
            fail($sformatf("log entry %h, expected RAM %0d kind %0d index %0d", errlog_head,
                           want.ram, want.kind, want.index));
          popped++;
        end
      end else if (expected_log.size() != 0) begin
        fail("log empty while entries are expected");
      end else begin
        overflow_expected = 0;
      end
      @(negedge clk);
      errlog_pop = 1'b0;
    end
  endtask

  task automatic ask_quarantine(input integer queue);
    begin
      qr_asked[queue] = 1;
      qr_waiting[queue] = 1;
    end
  endtask

  // Drive one datapath event at a negative edge and model it in log order
  task automatic datapath_events(input bit read, input bit dec, input bit walk, input bit entry_bad);
    entry_t entry;
    begin
      @(negedge clk);
      read_error_valid = read;
      read_error_ram = $urandom_range(0, 1);
      read_error_index = $urandom_range(0, 7);
      read_error_queue = $urandom;
      dec_error_valid = dec;
      dec_error_record = $urandom_range(0, 7);
      dec_error_queue = $urandom;
      walk_error_valid = walk;
      walk_error_buffer = $urandom_range(0, 7);
      entry_error_valid = entry_bad;
      entry_error_index = $urandom_range(0, 7);
      if (read) ask_quarantine(read_error_queue);
      if (dec) ask_quarantine(dec_error_queue);
      @(negedge clk);
      read_error_valid = 1'b0;
      dec_error_valid = 1'b0;
      walk_error_valid = 1'b0;
      entry_error_valid = 1'b0;

      // Leave time for the batch to reach the log, so that no later event overtakes it
      repeat (6) @(negedge clk);
    end
  endtask

  // Model the log order: the events of one cycle go in source order, reader first and
  // the scrub last
  always @(posedge clk) begin
    entry_t entry;
    integer ram;
    if (rst_n && !dp_rst) begin
      start_cycle();
      if (read_error_valid) begin
        entry.ram = read_error_ram;
        entry.kind = `MTM_ERR_KIND_UNCORRECTABLE;
        entry.index = read_error_index;
        model_log(entry);
      end
      if (entry_error_valid) begin
        entry.ram = `MTM_ERR_RAM_ENTRY;
        entry.kind = `MTM_ERR_KIND_UNCORRECTABLE;
        entry.index = entry_error_index;
        model_log(entry);
      end
      if (dec_error_valid) begin
        entry.ram = `MTM_ERR_RAM_RECORD;
        entry.kind = `MTM_ERR_KIND_UNCORRECTABLE;
        entry.index = dec_error_record;
        model_log(entry);
      end
      if (walk_error_valid) begin
        entry.ram = `MTM_ERR_RAM_LINK;
        entry.kind = `MTM_ERR_KIND_UNCORRECTABLE;
        entry.index = walk_error_buffer;
        model_log(entry);
      end
      for (ram = 0; ram < RAMS; ram = ram + 1) begin
        if (sc_rsp_valid[ram]) begin
          if (sc_rsp_single[ram] || sc_rsp_double[ram]) begin
            entry.ram = ram;
            entry.kind = sc_rsp_double[ram] ? `MTM_ERR_KIND_UNCORRECTABLE :
                `MTM_ERR_KIND_CORRECTED;
            entry.index = scrub_index[ram] % (1 << (ram == 0 ? BUF_W : ram == 1 ? REC_W : ENT_W));
            model_log(entry);
          end
          scrub_index[ram] = scrub_index[ram] + 1;
          scrub_seen[ram] = scrub_seen[ram] + 1;
        end
      end
      end_cycle();
    end
  end

  task automatic settle();
    repeat (30) @(negedge clk);
  endtask

  function automatic longint saturated(input longint count);
    return (count > 64'hFFFF_FFFF) ? 64'hFFFF_FFFF : count;
  endfunction

  task automatic check_counts(input string where);
    begin
      settle();
      if (scrub_corrected != saturated(expected_corrected))
        fail($sformatf("%s: SCRUB_CORRECTED %0d, expected %0d", where, scrub_corrected,
                       saturated(expected_corrected)));
      if (scrub_uncorrectable != saturated(expected_uncorrectable))
        fail($sformatf("%s: SCRUB_UNCORRECTABLE %0d, expected %0d", where, scrub_uncorrectable,
                       saturated(expected_uncorrectable)));
      if (single_pulses != expected_single_pulses || double_pulses != expected_double_pulses)
        fail($sformatf("%s: %0d single and %0d double pulses, expected %0d and %0d", where,
                       single_pulses, double_pulses, expected_single_pulses,
                       expected_double_pulses));
      if (errlog_count != expected_log.size())
        fail($sformatf("%s: log holds %0d, expected %0d", where, errlog_count,
                       expected_log.size()));
      if (errlog_overflow != overflow_expected)
        fail($sformatf("%s: overflow %0d, expected %0d", where, errlog_overflow,
                       overflow_expected));
    end
  endtask

  // Load both counters with one value, which scrubbing alone would take hours to reach.
  // The unit keeps each counter in two 16-bit pieces and the high piece plus one.
  task automatic load_counters(input [31:0] value);
    integer counter;
    begin
      settle();

      // Hold the checker's assertions over the load, because the counters then jump
      $assertoff;
      for (counter = 0; counter < 2; counter = counter + 1) begin
        u_dut.count_low_reg[counter] = value[15:0];
        u_dut.count_high_reg[counter] = value[31:16];
        u_dut.count_high_plus_reg[counter] = value[31:16] + 16'd1;
      end
      expected_corrected = value;
      expected_uncorrectable = value;
      @(negedge clk);
      $asserton;
      if (scrub_corrected != value || scrub_uncorrectable != value)
        fail($sformatf("counters read %h and %h after loading %h", scrub_corrected,
                       scrub_uncorrectable, value));
    end
  endtask

  // Empty a log that overflowed and clear its overflow flag
  task automatic empty_log();
    begin
      expected_log.delete();
      while (errlog_head[31]) begin
        @(negedge clk);
        errlog_pop = 1'b1;
        @(negedge clk);
        errlog_pop = 1'b0;
      end
      pop_log();
      settle();
      if (errlog_overflow) fail("overflow flag not cleared by reading the empty log");
    end
  endtask

  task automatic drain_log();
    begin
      while (errlog_head[31]) pop_log();
      pop_log();
    end
  endtask

  integer count;
  integer ram;
  integer lost_before;

  initial begin
    for (ram = 0; ram < RAMS; ram = ram + 1) begin
      scrub_index[ram] = 0;
      scrub_seen[ram] = 0;
    end
    $display("integ test: BUF_W %0d REC_W %0d ENT_W %0d", BUF_W, REC_W, ENT_W);
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);
    init_done = 1'b1;

    // Phase 1: scrub with corrected and uncorrectable words, log read as it fills
    $display("phase 1: scrub with errors, log drained as it fills");
    cfg_scrub_en = 1'b1;
    for (count = 0; count < EVENTS; count = count + 1) begin
      @(negedge clk);
      if (errlog_count > 8) pop_log();
    end
    cfg_scrub_en = 1'b0;
    settle();
    check_counts("phase 1");
    for (ram = 0; ram < RAMS; ram = ram + 1) begin
      if (scrub_seen[ram] < 100) fail($sformatf("RAM %0d scrubbed only %0d words", ram,
                                                scrub_seen[ram]));
    end
    drain_log();
    $display("phase 1: %0d %0d %0d words, %0d corrected, %0d uncorrectable, %0d popped",
             scrub_seen[0], scrub_seen[1], scrub_seen[2], expected_corrected,
             expected_uncorrectable, popped);

    // Phase 2: datapath events, some in the same cycle, repeats and quarantines
    $display("phase 2: datapath events and quarantine requests");
    ready_percent = 40;
    for (count = 0; count < 60; count = count + 1) begin
      datapath_events($urandom_range(0, 1), $urandom_range(0, 1), $urandom_range(0, 1),
                      $urandom_range(0, 1));
      while (errlog_count > 6) pop_log();
    end
    ready_percent = 100;
    settle();
    if (qr_waiting.size() != 0) fail($sformatf("%0d quarantines not sent", qr_waiting.size()));
    check_counts("phase 2");
    drain_log();

    // Phase 2b: six queues made uncorrectable at once, read and decrement errors in
    // consecutive cycles, while the queue manager takes nothing
    $display("phase 2b: six quarantines at once, and one source every cycle");
    ready_percent = 0;
    settle();
    for (count = 0; count < 6; count = count + 1) begin
      @(negedge clk);
      read_error_valid = 1'b1;
      read_error_ram = `MTM_ERR_RAM_RECORD;
      read_error_index = 16'(100 + count);
      read_error_queue = QUEUE_W'(3 * count + 1);
      dec_error_valid = (count % 2 == 1);
      dec_error_record = REC_W'(200 + count);
      dec_error_queue = QUEUE_W'(3 * count + 2);
      ask_quarantine(read_error_queue);
      if (dec_error_valid) ask_quarantine(dec_error_queue);
    end
    @(negedge clk);
    read_error_valid = 1'b0;
    dec_error_valid = 1'b0;
    repeat (40) @(negedge clk);
    ready_percent = 100;
    settle();
    if (qr_waiting.size() != 0)
      fail($sformatf("%0d of 9 quarantines not sent", qr_waiting.size()));
    if (errlog_overflow) fail("overflow with room in the log");
    check_counts("phase 2b");
    drain_log();

    // Phase 3: overflow, then the read of the empty log clears the flag
    $display("phase 3: log overflow");
    error_percent = 100;
    double_percent = 0;
    lost_before = expected_lost;
    cfg_scrub_en = 1'b1;
    wait (expected_lost > lost_before + 3);
    cfg_scrub_en = 1'b0;
    settle();
    if (errlog_count != LOG_DEPTH) fail($sformatf("full log holds %0d", errlog_count));
    if (!errlog_overflow)
      fail($sformatf("no overflow seen (model %0d, %0d lost)", overflow_expected, expected_lost));
    if (scrub_corrected != expected_corrected) fail("SCRUB_CORRECTED differs after overflow");

    // Empty the full log without the order check, because the three channels race for
    // its last free entry
    empty_log();
    error_percent = 2;
    double_percent = 1;

    // Phase 4: fatal flags, each logged once
    $display("phase 4: fatal free lists");
    @(negedge clk);
    fatal_vec = 3'b101;
    repeat (3) @(negedge clk);
    fatal_vec = 3'b111;
    begin
      entry_t entry;
      entry.kind = `MTM_ERR_KIND_FATAL;
      entry.index = 0;
      entry.ram = `MTM_ERR_RAM_LINK;
      expected_log.push_back(entry);
      entry.ram = `MTM_ERR_RAM_ENTRY;
      expected_log.push_back(entry);
      entry.ram = `MTM_ERR_RAM_RECORD;
      expected_log.push_back(entry);
    end
    repeat (20) @(negedge clk);
    check_counts("phase 4");
    drain_log();
    fatal_vec = 3'b000;

    // Phase 5: the audit, clean and mismatched, once per quiet window
    $display("phase 5: leak audit");
    cfg_audit_en = 1'b1;
    free_count = (1 << BUF_W) - HELD;
    held_count = HELD;
    quiet = 1'b1;
    repeat (300) @(negedge clk);
    if (audit_status != {1'b1, 1'b0, 14'd0, 16'((1 << BUF_W) - HELD)} || audit_held != HELD)
      fail($sformatf("audit status %h held %0d", audit_status, audit_held));
    if (audit_pulses != 0) fail("audit interrupt on a clean audit");
    held_count = HELD - 1;
    repeat (300) @(negedge clk);
    if (audit_status[30]) fail("second audit in one quiet window");
    quiet = 1'b0;
    @(negedge clk);
    quiet = 1'b1;
    repeat (300) @(negedge clk);
    if (!audit_status[30] || audit_held != HELD - 1) fail("mismatch not reported");
    if (audit_pulses != 1) fail($sformatf("%0d audit interrupts", audit_pulses));
    begin
      entry_t entry;
      entry.ram = `MTM_ERR_RAM_AUDIT;
      entry.kind = `MTM_ERR_KIND_AUDIT;
      entry.index = 0;
      expected_log.push_back(entry);
    end
    check_counts("phase 5");
    drain_log();
    quiet = 1'b0;

    // Phase 6: soft reset during scrub and audit, and a request in the first cycle after
    $display("phase 6: soft reset in mid-scrub and mid-audit");
    held_count = HELD;
    cfg_scrub_en = 1'b1;
    quiet = 1'b1;
    repeat (150) @(negedge clk);
    dp_rst = 1'b1;
    @(negedge clk);
    dp_rst = 1'b0;
    for (ram = 0; ram < RAMS; ram = ram + 1) begin
      scrub_index[ram] = 0;
    end
    known.delete();
    #1;
    if (audit_status != 0) fail("audit status kept over a soft reset");
    if (sc_req_valid !== 3'b111) fail("no scrub request in the first cycle after a soft reset");
    repeat (2000) @(negedge clk);
    cfg_scrub_en = 1'b0;
    check_counts("phase 6");
    drain_log();
    if (!audit_status[31]) fail("no audit after the soft reset");

    // Phase 7: counters across the boundary of their pieces, then at saturation
    $display("phase 7: counters across a piece boundary and at saturation");
    error_percent = 100;
    double_percent = 50;
    load_counters(32'h0000_FFC0);
    cfg_scrub_en = 1'b1;
    wait (expected_corrected > 64'h1_0040 && expected_uncorrectable > 64'h1_0040);
    cfg_scrub_en = 1'b0;
    check_counts("phase 7 boundary");
    empty_log();
    load_counters(32'hFFFF_FFC0);
    cfg_scrub_en = 1'b1;
    wait (expected_corrected > 64'h1_0000_0040 && expected_uncorrectable > 64'h1_0000_0040);
    repeat (500) @(negedge clk);
    cfg_scrub_en = 1'b0;
    check_counts("phase 7 saturation");
    if (scrub_corrected != 32'hFFFF_FFFF || scrub_uncorrectable != 32'hFFFF_FFFF)
      fail("counters not saturated");
    empty_log();
    $display("phase 7: %0d corrected and %0d uncorrectable words counted in all",
             expected_corrected, expected_uncorrectable);

    $display("integ test: %0d log entries checked, %0d lost to overflow", popped, expected_lost);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", errors);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
