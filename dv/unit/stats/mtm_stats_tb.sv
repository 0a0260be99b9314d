// Statistics unit test

`timescale 1ns / 1ps

`include "mtm_defs.vh"

module mtm_stats_tb;

  localparam int QUEUE_W = 8;
  localparam int BEAM_W = 5;
  localparam int LEN_W = 14;
  localparam int QUEUES = 1 << QUEUE_W;
  localparam int BEAMS = 1 << BEAM_W;
  localparam int COUNTERS = 26;
  localparam int SOURCES = 5;
  localparam int WATCHDOG = 3000000;

  // Sources in the order of the event buses, and the fewest cycles between events
  localparam int INTAKE = 0;
  localparam int ADMIT = 1;
  localparam int ENQ = 2;
  localparam int QMAN = 3;
  localparam int DEQ = 4;
  localparam int MIN_GAP[SOURCES] = '{6, 6, 2, 2, 2};

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic rst_n;

  logic [SOURCES-1:0] ev_valid;
  logic [2:0] ev_kind[SOURCES];
  logic [2:0] ev_reason[SOURCES];
  logic [QUEUE_W-1:0] ev_queue[SOURCES];
  logic [1:0] ev_color[SOURCES];
  logic [LEN_W-1:0] ev_length[SOURCES];

  logic host_req_valid;
  wire host_req_ready;
  logic [3:0] host_req_table;
  logic [3:0] host_req_op;
  logic [7:0] host_req_field;
  logic [15:0] host_req_index;
  logic [63:0] host_req_data;
  wire host_rsp_valid;
  wire [3:0] host_rsp_code;
  wire [63:0] host_rsp_data;
  wire snapshot_done;
  wire init_done;
  wire enq_ev_free;
  wire qman_ev_room;
  wire deq_ev_free;

  mtm_stats #(
      .QUEUE_W(QUEUE_W),
      .BEAM_W (BEAM_W)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .intake_ev_valid (ev_valid[INTAKE]),
      .intake_ev_kind  (ev_kind[INTAKE]),
      .intake_ev_reason(ev_reason[INTAKE]),
      .intake_ev_queue (ev_queue[INTAKE]),
      .intake_ev_color (ev_color[INTAKE]),
      .intake_ev_length(ev_length[INTAKE]),
      .admit_ev_valid  (ev_valid[ADMIT]),
      .admit_ev_kind   (ev_kind[ADMIT]),
      .admit_ev_reason (ev_reason[ADMIT]),
      .admit_ev_queue  (ev_queue[ADMIT]),
      .admit_ev_color  (ev_color[ADMIT]),
      .admit_ev_length (ev_length[ADMIT]),
      .enq_ev_valid    (ev_valid[ENQ]),
      .enq_ev_kind     (ev_kind[ENQ]),
      .enq_ev_reason   (ev_reason[ENQ]),
      .enq_ev_queue    (ev_queue[ENQ]),
      .enq_ev_color    (ev_color[ENQ]),
      .enq_ev_length   (ev_length[ENQ]),
      .qman_ev_valid   (ev_valid[QMAN]),
      .qman_ev_kind    (ev_kind[QMAN]),
      .qman_ev_reason  (ev_reason[QMAN]),
      .qman_ev_queue   (ev_queue[QMAN]),
      .qman_ev_color   (ev_color[QMAN]),
      .qman_ev_length  (ev_length[QMAN]),
      .deq_ev_valid    (ev_valid[DEQ]),
      .deq_ev_kind     (ev_kind[DEQ]),
      .deq_ev_reason   (ev_reason[DEQ]),
      .deq_ev_queue    (ev_queue[DEQ]),
      .deq_ev_color    (ev_color[DEQ]),
      .deq_ev_length   (ev_length[DEQ]),
      .enq_ev_free     (enq_ev_free),
      .qman_ev_room    (qman_ev_room),
      .deq_ev_free     (deq_ev_free),
      .host_req_valid  (host_req_valid),
      .host_req_ready  (host_req_ready),
      .host_req_table  (host_req_table),
      .host_req_op     (host_req_op),
      .host_req_field  (host_req_field),
      .host_req_index  (host_req_index),
      .host_req_data   (host_req_data),
      .host_rsp_valid  (host_rsp_valid),
      .host_rsp_code   (host_rsp_code),
      .host_rsp_data   (host_rsp_data),
      .snapshot_done   (snapshot_done),
      .init_done       (init_done)
  );

  int errors = 0;
  int cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $error("watchdog expired");
      $fatal(1, "TEST FAILED");
    end
  end

  task automatic check(input longint unsigned got, input longint unsigned expected,
                       input string what);
    if (got !== expected) begin
      if (errors < 20) $error("%s: got %0d (%h), expected %0d (%h)", what, got, got, expected,
                              expected);
      errors++;
    end
  endtask

  // Counter model: every event that is driven counts at once
  longint unsigned queue_model[QUEUES][COUNTERS];
  longint unsigned beam_model[BEAMS][COUNTERS];

  function automatic void count(input int queue, input int counter, input longint unsigned step);
    queue_model[queue][counter] += step;
    beam_model[queue>>(QUEUE_W-BEAM_W)][counter] += step;
  endfunction

  function automatic void model_event(input int kind, input int reason, input int queue,
                                      input int color, input int length);
    case (kind)
      `MTM_EV_ENQ, `MTM_EV_ENQ_MARKED: begin
        count(queue, `MTM_CNT_ENQ_PKTS, 1);
        count(queue, `MTM_CNT_ENQ_BYTES, length);
        if (kind == `MTM_EV_ENQ_MARKED) count(queue, `MTM_CNT_MARKED, 1);
      end
      `MTM_EV_SENT: begin
        count(queue, `MTM_CNT_SENT_PKTS, 1);
        count(queue, `MTM_CNT_SENT_BYTES, length);
      end
      default: count(queue, `MTM_CNT_DROP_BASE + 3 * reason + color, 1);
    endcase
  endfunction

  // Event sources, each within its own rate
  int traffic = 0;
  int percent[SOURCES] = '{100, 100, 100, 100, 100};
  int focus = -1;
  int gap[SOURCES];
  int min_gap[SOURCES] = MIN_GAP;
  int driven = 0;

  // All sources together stay within the envelope of the design notes: 2 events in 5
  // cycles over the long run, with bursts of up to 8 events
  localparam int ENVELOPE_DEPTH = 8 * 5;
  int envelope = ENVELOPE_DEPTH;
  int envelope_rate = 2;

  always @(posedge clk) begin
    if (envelope + envelope_rate <= ENVELOPE_DEPTH) envelope += envelope_rate;
    else envelope = ENVELOPE_DEPTH;
  end

  function automatic int draw_queue();
    if (focus >= 0) return focus;
    return $urandom % QUEUES;
  endfunction

  // enq and deq send an event only with one of their 16 slots. qman's events follow the
  // enqueue commands, which are presented only while qman_ev_room is high, taken at most
  // every other cycle, perhaps much later, and counted 5 cycles after they are taken.
  localparam int EVENT_SLOTS = 16;
  localparam int QMAN_LATENCY = 5;

  int slots[SOURCES] = '{0, 0, EVENT_SLOTS, 0, EVENT_SLOTS};
  int take_percent = 100;
  bit qman_held = 0;
  int qman_last_take = 0;
  int qman_command[5];
  int qman_line[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      slots[ENQ] = EVENT_SLOTS;
      slots[DEQ] = EVENT_SLOTS;
    end else begin
      if (enq_ev_free) slots[ENQ]++;
      if (deq_ev_free) slots[DEQ]++;
      if (slots[ENQ] > EVENT_SLOTS || slots[DEQ] > EVENT_SLOTS) begin
        $error("more event slots returned than taken");
        errors++;
      end
    end
  end

  function automatic bit slot_free(input int source);
    if (source == ENQ || source == DEQ) return slots[source] > 0;
    if (source == QMAN) return !qman_held && qman_ev_room;
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    int kind;
    int reason;
    int queue;
    int color;
    int length;
    int first;
    first = $urandom % SOURCES;

    // Send the event of a command that qman took 5 cycles ago, then take a held one
    ev_valid[QMAN] <= 1'b0;
    if (rst_n && qman_line.size() != 0 && qman_line[0] == cycle) begin
      void'(qman_line.pop_front());
      ev_valid[QMAN]  <= 1'b1;
      ev_kind[QMAN]   <= qman_command[0][2:0];
      ev_reason[QMAN] <= 3'd0;
      ev_queue[QMAN]  <= qman_command[1][QUEUE_W-1:0];
      ev_color[QMAN]  <= qman_command[2][1:0];
      ev_length[QMAN] <= qman_command[3][LEN_W-1:0];
      model_event(qman_command[0], 0, qman_command[1], qman_command[2], qman_command[3]);
      driven++;
    end
    if (rst_n && qman_held && qman_line.size() == 0 && cycle - qman_last_take >= 2 &&
        ($urandom % 100) < take_percent) begin
      qman_held = 0;
      qman_last_take = cycle;
      qman_line.push_back(cycle + QMAN_LATENCY);
    end

    for (int turn = 0; turn < SOURCES; turn++) begin
      automatic int source = (first + turn) % SOURCES;
      if (source != QMAN) ev_valid[source] <= 1'b0;
      if (!rst_n) begin
        gap[source] = 0;
      end else if (gap[source] > 0) begin
        gap[source]--;
      end else if (traffic != 0 && ($urandom % 100) < percent[source] && envelope >= 5 &&
                   slot_free(source)) begin
        envelope -= 5;
        queue  = draw_queue();
        color  = $urandom % 3;
        length = 1 + $urandom % `MTM_MAX_PKT;
        reason = 0;
        case (source)
          INTAKE: begin
            kind   = `MTM_EV_DROP;
            reason = `MTM_DROP_POLICED;
          end
          ADMIT: begin
            kind = `MTM_EV_DROP;
            case ($urandom % 5)
              0: reason = `MTM_DROP_WRED;
              1: reason = `MTM_DROP_THRESHOLD;
              2: reason = `MTM_DROP_EXHAUSTED;
              3: reason = `MTM_DROP_ERROR;
              default: reason = `MTM_DROP_FLUSH;
            endcase
          end
          ENQ: begin
            kind   = `MTM_EV_DROP;
            reason = ($urandom % 2) ? `MTM_DROP_ERROR : `MTM_DROP_FLUSH;
          end
          QMAN: begin
            kind = ($urandom % 4 == 0) ? `MTM_EV_ENQ_MARKED : `MTM_EV_ENQ;
          end
          default: begin
            case ($urandom % 4)
              0: begin
                kind   = `MTM_EV_DROP;
                reason = `MTM_DROP_AGE;
              end
              1: begin
                kind   = `MTM_EV_DROP;
                reason = `MTM_DROP_ERROR;
              end
              default: kind = `MTM_EV_SENT;
            endcase
          end
        endcase
        if (source == QMAN) begin
          qman_held = 1;
          qman_command = '{kind, queue, color, length, 0};
        end else begin
          if (source == ENQ || source == DEQ) slots[source]--;
          ev_valid[source]  <= 1'b1;
          ev_kind[source]   <= kind[2:0];
          ev_reason[source] <= reason[2:0];
          ev_queue[source]  <= queue[QUEUE_W-1:0];
          ev_color[source]  <= color[1:0];
          ev_length[source] <= length[LEN_W-1:0];
          model_event(kind, reason, queue, color, length);
          driven++;
        end
        gap[source] = min_gap[source] - 1;
      end
    end
  end

  // Host requests, one at a time as the control unit sends them
  task automatic host(input int table_id, input int op, input int field, input int index,
                      output logic [3:0] code, output logic [63:0] data);
    int waited;
    host_req_valid <= 1'b1;
    host_req_table <= table_id[3:0];
    host_req_op    <= op[3:0];
    host_req_field <= field[7:0];
    host_req_index <= index[15:0];
    host_req_data  <= {$urandom, $urandom};
    do @(posedge clk); while (!host_req_ready);
    host_req_valid <= 1'b0;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > 2000) begin
        $error("no response to table %0d op %0d", table_id, op);
        $fatal(1, "TEST FAILED");
      end
    end while (!host_rsp_valid);
    code = host_rsp_code;
    data = host_rsp_data;
  endtask

  task automatic read_counter(input int table_id, input int field, output longint unsigned value);
    logic [3:0] code;
    logic [63:0] data;
    host(table_id, `MTM_OP_READ, field, $urandom % 65536, code, data);
    check(code, `MTM_RC_OK, "READ code");
    value = data;
  endtask

  // Snapshot an entry and return its counters read back through the buffer
  task automatic snapshot(input int table_id, input int index, input bit clear,
                          output longint unsigned values[COUNTERS]);
    logic [3:0] code;
    logic [63:0] data;
    host(table_id, clear ? `MTM_OP_SNAPSHOT_CLEAR : `MTM_OP_SNAPSHOT, $urandom % 256, index,
         code, data);
    check(code, `MTM_RC_OK, "SNAPSHOT code");
    for (int field = 0; field < COUNTERS; field++) begin
      read_counter(table_id, field, values[field]);
    end
  endtask

  function automatic longint unsigned model_value(input int table_id, input int index,
                                                  input int field);
    if (table_id == `MTM_TBL_STATS_BEAM) return beam_model[index][field];
    return queue_model[index][field];
  endfunction

  // Compare an entry with the model once its events have all been counted
  task automatic check_entry(input int table_id, input int index, input bit clear);
    longint unsigned values[COUNTERS];
    snapshot(table_id, index, clear, values);
    for (int field = 0; field < COUNTERS; field++) begin
      check(values[field], model_value(table_id, index, field),
            $sformatf("%s %0d counter %0d", (table_id == `MTM_TBL_STATS_BEAM) ? "beam" : "queue",
                      index, field));
      if (clear) begin
        if (table_id == `MTM_TBL_STATS_BEAM) beam_model[index][field] = 0;
        else queue_model[index][field] = 0;
      end
    end
  endtask

  // Let every driven event reach the counters, within the bound of the specification
  task automatic quiesce;
    traffic = 0;
    repeat (256) @(posedge clk);
  endtask

  // Snapshots with clear while traffic runs: the copies and the rest add up to the total
  longint unsigned total_model[COUNTERS];
  longint unsigned taken[COUNTERS];

  task automatic clear_under_traffic(input int table_id, input int index, input int rounds);
    longint unsigned values[COUNTERS];
    for (int field = 0; field < COUNTERS; field++) begin
      taken[field] = 0;
      total_model[field] = model_value(table_id, index, field);
    end
    for (int round = 0; round < rounds; round++) begin
      repeat ($urandom % 200) @(posedge clk);
      snapshot(table_id, index, 1'b1, values);
      for (int field = 0; field < COUNTERS; field++) taken[field] += values[field];
    end
    quiesce();
    snapshot(table_id, index, 1'b1, values);
    for (int field = 0; field < COUNTERS; field++) begin
      taken[field] += values[field];
      check(taken[field], model_value(table_id, index, field),
            $sformatf("sum of cleared snapshots, field %0d", field));
      if (table_id == `MTM_TBL_STATS_BEAM) beam_model[index][field] = 0;
      else queue_model[index][field] = 0;
    end
  endtask

  // A snapshot without clear under traffic lies between the model 256 cycles before the
  // command, whose events must all be counted by then, and the model after it
  task automatic bounded_under_traffic(input int table_id, input int index);
    longint unsigned earlier[COUNTERS];
    longint unsigned values[COUNTERS];
    logic [3:0] code;
    logic [63:0] data;
    for (int field = 0; field < COUNTERS; field++) begin
      earlier[field] = model_value(table_id, index, field);
    end
    repeat (256) @(posedge clk);
    host(table_id, `MTM_OP_SNAPSHOT, 0, index, code, data);
    check(code, `MTM_RC_OK, "SNAPSHOT code");
    for (int field = 0; field < COUNTERS; field++) begin
      read_counter(table_id, field, values[field]);
      if (values[field] < earlier[field] || values[field] > model_value(table_id, index, field))
      begin
        $error("field %0d: snapshot %0d outside the model's %0d to %0d", field, values[field],
               earlier[field], model_value(table_id, index, field));
        errors++;
      end
    end
  endtask

  int snapshots_done = 0;

  task automatic levels;
    $display("mtm_stats_tb: highest FIFO levels %0d %0d %0d %0d %0d", most[INTAKE], most[ADMIT],
             most[ENQ], most[QMAN], most[DEQ]);
    most = '{0, 0, 0, 0, 0};
  endtask
  int most[SOURCES] = '{0, 0, 0, 0, 0};

  // Record the highest level of each event FIFO
  always @(posedge clk) begin
    if (rst_n && init_done) begin
      if (u_dut.intake_count > most[INTAKE]) most[INTAKE] = u_dut.intake_count;
      if (u_dut.admit_count > most[ADMIT]) most[ADMIT] = u_dut.admit_count;
      if (u_dut.enq_count > most[ENQ]) most[ENQ] = u_dut.enq_count;
      if (u_dut.qman_count > most[QMAN]) most[QMAN] = u_dut.qman_count;
      if (u_dut.deq_count > most[DEQ]) most[DEQ] = u_dut.deq_count;
    end
  end

  always @(posedge clk) begin
    if (rst_n && snapshot_done) snapshots_done++;
  end

  logic [ 3:0] code;
  logic [63:0] data;
  longint unsigned values[COUNTERS];
  int start;
  int snaps;

  initial begin
    rst_n = 1'b0;
    host_req_valid = 1'b0;
    ev_valid = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    $display("mtm_stats_tb: commands while the counters are cleared");
    host(`MTM_TBL_STATS_QUEUE, `MTM_OP_SNAPSHOT, 0, 3, code, data);
    check(code, `MTM_RC_BUSY, "SNAPSHOT during initialization");
    while (!init_done) @(posedge clk);

    $display("mtm_stats_tb: return codes");
    host(`MTM_TBL_STATS_QUEUE, `MTM_OP_WRITE, 0, 3, code, data);
    check(code, `MTM_RC_BAD_FIELD, "WRITE");
    host(`MTM_TBL_STATS_BEAM, `MTM_OP_READ, 26, 3, code, data);
    check(code, `MTM_RC_BAD_FIELD, "READ of field 26");
    host(`MTM_TBL_STATS_QUEUE, `MTM_OP_READ, 255, 3, code, data);
    check(code, `MTM_RC_BAD_FIELD, "READ of field 255");
    host(`MTM_TBL_STATS_QUEUE, `MTM_OP_FLUSH, 0, 3, code, data);
    check(code, `MTM_RC_BAD_OP, "FLUSH");
    host(`MTM_TBL_STATS_BEAM, `MTM_OP_RESUME, 0, 3, code, data);
    check(code, `MTM_RC_BAD_OP, "RESUME");
    host(`MTM_TBL_STATS_BEAM, 6, 0, 3, code, data);
    check(code, `MTM_RC_BAD_OP, "operation 6");
    host(`MTM_TBL_STATS_QUEUE, `MTM_OP_SNAPSHOT, 0, QUEUES, code, data);
    check(code, `MTM_RC_BAD_INDEX, "queue index 256");
    host(`MTM_TBL_STATS_BEAM, `MTM_OP_SNAPSHOT_CLEAR, 0, BEAMS, code, data);
    check(code, `MTM_RC_BAD_INDEX, "beam index 32");
    host(`MTM_TBL_STATS_BEAM, `MTM_OP_SNAPSHOT, 0, 65535, code, data);
    check(code, `MTM_RC_BAD_INDEX, "beam index 65535");
    for (int field = 0; field < COUNTERS; field++) begin
      read_counter(`MTM_TBL_STATS_QUEUE, field, values[0]);
      check(values[0], 0, "queue buffer before any snapshot");
      read_counter(`MTM_TBL_STATS_BEAM, field, values[0]);
      check(values[0], 0, "beam buffer before any snapshot");
    end
    check_entry(`MTM_TBL_STATS_QUEUE, 200, 1'b0);
    check_entry(`MTM_TBL_STATS_BEAM, 31, 1'b0);
    check(snapshots_done, 2, "snapshot interrupts");

    $display("mtm_stats_tb: mixed traffic from every source at its highest rate");
    traffic = 1;
    repeat (20000) @(posedge clk);
    quiesce();
    for (int queue = 0; queue < QUEUES; queue++) check_entry(`MTM_TBL_STATS_QUEUE, queue, 1'b0);
    for (int beam = 0; beam < BEAMS; beam++) check_entry(`MTM_TBL_STATS_BEAM, beam, 1'b0);
    $display("mtm_stats_tb: %0d events driven", driven);

    levels();
    $display("mtm_stats_tb: back-to-back events on one queue");
    focus = 77;
    traffic = 1;
    repeat (6000) @(posedge clk);
    quiesce();
    check_entry(`MTM_TBL_STATS_QUEUE, 77, 1'b0);
    check_entry(`MTM_TBL_STATS_BEAM, 77 >> 3, 1'b0);

    levels();
    $display("mtm_stats_tb: 16 Mpps of enqueues and sends on one queue, one packet per 6 cycles");
    percent = '{0, 0, 0, 100, 100};
    traffic = 1;
    min_gap = '{6, 6, 6, 6, 6};
    repeat (18000) @(posedge clk);
    quiesce();
    min_gap = MIN_GAP;
    check_entry(`MTM_TBL_STATS_QUEUE, 77, 1'b1);
    check_entry(`MTM_TBL_STATS_BEAM, 77 >> 3, 1'b1);

    levels();
    $display("mtm_stats_tb: snapshots with clear under traffic on one queue");
    percent = '{100, 100, 100, 100, 100};
    traffic = 1;
    clear_under_traffic(`MTM_TBL_STATS_QUEUE, 77, 40);
    traffic = 1;
    clear_under_traffic(`MTM_TBL_STATS_BEAM, 77 >> 3, 40);

    levels();
    $display("mtm_stats_tb: snapshots under traffic on every queue");
    focus = -1;
    traffic = 1;
    for (int round = 0; round < 30; round++) begin
      bounded_under_traffic(`MTM_TBL_STATS_QUEUE, $urandom % QUEUES);
      bounded_under_traffic(`MTM_TBL_STATS_BEAM, $urandom % BEAMS);
    end
    traffic = 1;
    clear_under_traffic(`MTM_TBL_STATS_QUEUE, 5, 20);

    levels();
    $display("mtm_stats_tb: enq and deq at one event per cycle, qman at one per 2, intake and admit at one per 6");
    quiesce();
    envelope_rate = 25;
    min_gap = '{12, 12, 1, 2, 1};
    for (int round = 0; round < 4; round++) begin
      take_percent = 100 - 30 * round;
      traffic = 1;
      repeat (3000) @(posedge clk);
      bounded_under_traffic(`MTM_TBL_STATS_QUEUE, $urandom % QUEUES);
      traffic = 1;
      clear_under_traffic(`MTM_TBL_STATS_BEAM, $urandom % BEAMS, 5);
      quiesce();
      for (int queue = 0; queue < QUEUES; queue++) check_entry(`MTM_TBL_STATS_QUEUE, queue, 1'b0);
      for (int beam = 0; beam < BEAMS; beam++) check_entry(`MTM_TBL_STATS_BEAM, beam, 1'b0);
      $display("mtm_stats_tb: round %0d, qman takes %0d%% of cycles, %0d events", round,
               take_percent, driven);
      levels();
    end
    min_gap = MIN_GAP;
    envelope_rate = 2;
    take_percent = 100;

    levels();
    $display("mtm_stats_tb: wrap at 2^64");
    quiesce();
    check_entry(`MTM_TBL_STATS_QUEUE, 9, 1'b1);
    u_dut.u_queue_pipe.u_big.g_flops.mem[{3'd0, 8'd9}][127:64] = 64'hFFFF_FFFF_FFFF_FFF0;
    queue_model[9][`MTM_CNT_ENQ_BYTES] = 64'hFFFF_FFFF_FFFF_FFF0;
    focus = 9;
    percent = '{0, 0, 0, 100, 0};
    traffic = 1;
    repeat (100) @(posedge clk);
    quiesce();
    check_entry(`MTM_TBL_STATS_QUEUE, 9, 1'b1);

    $display("mtm_stats_tb: %0d snapshot interrupts, %0d events", snapshots_done, driven);
    levels();
    $display("mtm_stats_tb: %0d errors", errors);
    if (errors != 0) begin
      $error("TEST FAILED with %0d errors", errors);
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
