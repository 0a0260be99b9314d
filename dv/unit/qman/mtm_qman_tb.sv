// Queue manager test

`timescale 1ns / 1ps

module mtm_qman_tb #(
    parameter int ENT_W = 14
);

  localparam int QUEUE_W = 8;
  localparam int BEAM_W = 5;
  localparam int REC_W = 14;
  localparam int LEN_W = 14;
  localparam int NQ = 1 << QUEUE_W;
  localparam int ENTRIES = 1 << ENT_W;
  localparam int WATCHDOG = 2000000;

  localparam int QEV_APPEND = 0;
  localparam int QEV_POP_DONE = 1;
  localparam int QEV_POP_MISS = 2;
  localparam int DROP_FLUSH = 6;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic               rst_n;
  logic               dp_rst;
  logic               dp_stop;
  wire                init_done;
  wire                fatal;
  logic               eq_valid;
  wire                eq_ready;
  logic [QUEUE_W-1:0] eq_queue;
  logic [  REC_W-1:0] eq_record;
  logic [  LEN_W-1:0] eq_length;
  logic               pop_valid;
  wire                pop_ready;
  logic [QUEUE_W-1:0] pop_queue;
  wire                pc_valid;
  logic               pc_ready;
  wire  [QUEUE_W-1:0] pc_queue;
  wire  [  REC_W-1:0] pc_record;
  wire  [  LEN_W-1:0] pc_length;
  wire                qe_valid;
  logic               qe_ready;
  wire  [QUEUE_W-1:0] qe_queue;
  wire  [        1:0] qe_kind;
  wire  [  LEN_W-1:0] qe_length;
  wire                qe_length_valid;
  wire                fq_block_valid;
  logic               fq_block_ready;
  wire  [QUEUE_W-1:0] fq_block_queue;
  logic               fq_ack_valid;
  logic [QUEUE_W-1:0] fq_ack_queue;
  wire                fq_resume_valid;
  logic               fq_resume_ready;
  wire  [QUEUE_W-1:0] fq_resume_queue;
  wire                qd_valid;
  logic               qd_ready;
  wire  [  REC_W-1:0] qd_record;
  wire  [QUEUE_W-1:0] qd_queue;
  wire  [        2:0] qd_reason;
  wire  [  LEN_W-1:0] qd_length;
  wire                qf_valid;
  wire  [QUEUE_W-1:0] qf_queue;
  wire                qf_flush;
  wire                qf_quarantine;
  wire                entry_free;
  logic               qf_room;
  logic               qr_valid;
  wire                qr_ready;
  logic [QUEUE_W-1:0] qr_queue;
  wire                entry_error_valid;
  logic               inject_arm;
  wire                inject_done;
  logic               host_req_valid;
  wire                host_req_ready;
  logic [        3:0] host_req_table;
  logic [        3:0] host_req_op;
  logic [        7:0] host_req_field;
  logic [       15:0] host_req_index;
  logic [       63:0] host_req_data;
  wire                host_rsp_valid;
  wire  [        3:0] host_rsp_code;
  wire  [       63:0] host_rsp_data;
  wire                ev_valid;
  wire  [        1:0] ev_kind;

  mtm_qman #(
      .QUEUE_W(QUEUE_W),
      .BEAM_W (BEAM_W),
      .REC_W  (REC_W),
      .ENT_W  (ENT_W)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .dp_rst         (dp_rst),
      .dp_stop        (dp_stop),
      .init_done      (init_done),
      .fatal          (fatal),
      .eq_valid       (eq_valid),
      .eq_ready       (eq_ready),
      .eq_queue       (eq_queue),
      .eq_record      (eq_record),
      .eq_length      (eq_length),
      .pop_valid      (pop_valid),
      .pop_ready      (pop_ready),
      .pop_queue      (pop_queue),
      .pc_valid       (pc_valid),
      .pc_ready       (pc_ready),
      .pc_queue       (pc_queue),
      .pc_record      (pc_record),
      .pc_length      (pc_length),
      .qe_valid       (qe_valid),
      .qe_ready       (qe_ready),
      .qe_queue       (qe_queue),
      .qe_kind        (qe_kind),
      .qe_length      (qe_length),
      .qe_length_valid(qe_length_valid),
      .fq_block_valid (fq_block_valid),
      .fq_block_ready (fq_block_ready),
      .fq_block_queue (fq_block_queue),
      .fq_ack_valid   (fq_ack_valid),
      .fq_ack_queue   (fq_ack_queue),
      .fq_resume_valid(fq_resume_valid),
      .fq_resume_ready(fq_resume_ready),
      .fq_resume_queue(fq_resume_queue),
      .qd_valid       (qd_valid),
      .qd_ready       (qd_ready),
      .qd_record      (qd_record),
      .qd_queue       (qd_queue),
      .qd_reason      (qd_reason),
      .qd_length      (qd_length),
      .qf_valid       (qf_valid),
      .qf_queue       (qf_queue),
      .qf_flush       (qf_flush),
      .qf_quarantine  (qf_quarantine),
      .qf_raised      (),
      .qf_room        (qf_room),
      .entry_free     (entry_free),
      .host_req_valid (host_req_valid),
      .host_req_ready (host_req_ready),
      .host_req_table (host_req_table),
      .host_req_op    (host_req_op),
      .host_req_field (host_req_field),
      .host_req_index (host_req_index),
      .host_req_data  (host_req_data),
      .host_rsp_valid (host_rsp_valid),
      .host_rsp_code  (host_rsp_code),
      .host_rsp_data  (host_rsp_data),
      .ev_valid       (ev_valid),
      .ev_kind        (ev_kind),
      .ev_reason      (),
      .ev_queue       (),
      .ev_color       (),
      .ev_length      (),
      .qr_valid       (qr_valid),
      .qr_ready       (qr_ready),
      .qr_queue       (qr_queue),
      .entry_error_valid(entry_error_valid),
      .entry_error_index(),
      .sc_req_valid   (1'b0),
      .sc_req_ready   (),
      .sc_req_index   ('0),
      .sc_rsp_valid   (),
      .sc_rsp_single  (),
      .sc_rsp_double  (),
      .inject_arm     (inject_arm),
      .inject_double  (1'b1),
      .inject_done    (inject_done)
  );

  int errors = 0;
  longint cycle = 0;
  string scenario = "reset";

  task automatic fail(input string text);
    errors++;
    $error("[%0d] %s: %s", cycle, scenario, text);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $error("watchdog expired in %s (host state %0d, removing %0d, hold %0d, resume %0d%0d)",
             scenario, dut.u_flush.host_state_reg, dut.u_flush.removing_reg, dut.u_flush.hold_reg,
             dut.u_flush.resume_wait_reg, dut.u_flush.resume_valid_reg);
      $display("TEST FAILED");
      $finish;
    end
  end

  // Reference contents of every queue, in arrival order
  int ref_record[NQ][$];
  int ref_length[NQ][$];
  bit flushed[NQ];
  int in_use = 0;

  // Arrivals to drive
  int arrival_queue[$];
  int arrival_length[$];
  int next_record = 0;
  int eq_percent = 80;
  bit eq_spaced = 1'b0;

  // Scheduler model, with its own list of lengths per queue and the pops it made
  int sched_list[NQ][$];
  bit blocked[NQ];
  bit held[NQ];
  int pending[NQ];
  int pop_wait_queue[$];
  int pop_wait_length[$];
  int done_queue[$];
  int done_length[$];
  int owed[NQ];
  bit popping = 1'b1;
  int pop_percent = 50;
  int qe_ready_percent = 90;
  int ack_wait = 0;
  int ack_queue;
  int wild_pops = 0;
  bit expect_miss = 1'b0;

  // Sinks
  int pc_ready_percent = 80;
  int qd_ready_percent = 80;
  int sent = 0;
  int removed = 0;
  int dropped_arrivals = 0;
  int counts = 0;
  int drops = 0;
  int frees = 0;
  int misses = 0;
  int accepted = 0;
  longint eq_times[$];
  longint pop_times[$];
  longint answer_times[$];

  task automatic enqueue(input int queue, input int length);
    arrival_queue.push_back(queue);
    arrival_length.push_back(length);
  endtask

  // Drive enqueues
  always @(posedge clk) begin
    if (!rst_n || dp_rst) begin
      eq_valid <= 1'b0;
    end else begin
      if (eq_valid && eq_ready) begin
        ref_record[eq_queue].push_back(eq_record);
        ref_length[eq_queue].push_back(eq_length);
        in_use++;
        accepted++;
        eq_times.push_back(cycle);
      end
      if (!eq_valid || eq_ready) begin
        // Leave a cycle free after each accepted arrival when spaced
        if (arrival_queue.size() != 0 && in_use < ENTRIES - 2 && !(eq_spaced && eq_valid) &&
            $urandom_range(99) < eq_percent) begin
          eq_valid  <= 1'b1;
          eq_queue  <= arrival_queue.pop_front();
          eq_length <= arrival_length.pop_front();
          eq_record <= next_record;
          next_record = (next_record + 1) % (1 << REC_W);
        end else begin
          eq_valid <= 1'b0;
        end
      end
    end
  end

  // Model the scheduler
  always @(posedge clk) begin
    int queue;
    fq_ack_valid <= 1'b0;
    if (!rst_n || dp_rst) begin
      pop_valid       <= 1'b0;
      qe_ready        <= 1'b0;
      fq_block_ready  <= 1'b0;
      fq_resume_ready <= 1'b0;
    end else begin
      // Take answers and appends in the order the queue manager sent them
      if (qe_valid && qe_ready) begin
        queue = qe_queue;
        if (qe_kind == QEV_POP_DONE || qe_kind == QEV_POP_MISS) begin
          if (pop_wait_queue.size() == 0 || pop_wait_queue[0] != queue) begin
            fail($sformatf("answer for queue %0d out of pop order", queue));
          end else begin
            void'(pop_wait_queue.pop_front());
            void'(pop_wait_length.pop_front());
          end
          pending[queue]--;
          answer_times.push_back(cycle);
        end
        // A miss can overtake the copies of earlier pops of its queue, so it releases the
        // first pop of the queue whose answer has not come yet
        if (qe_kind == QEV_POP_DONE) owed[queue]++;
        if (qe_kind == QEV_POP_MISS) begin
          int skip;
          skip = owed[queue];
          misses++;
          for (int index = 0; index < done_queue.size(); index++) begin
            if (done_queue[index] == queue) begin
              if (skip == 0) begin
                done_queue.delete(index);
                done_length.delete(index);
                break;
              end
              skip--;
            end
          end
          if (!expect_miss) begin
            fail($sformatf("pop of queue %0d missed (%0d held, flushed %0d, blocked %0d)", queue,
                           ref_record[queue].size(), flushed[queue], blocked[queue]));
          end
          sched_list[queue].delete();
        end else if (qe_length_valid) begin
          if (sched_list[queue].size() >= 2) begin
            fail($sformatf("third length listed for queue %0d", queue));
          end
          sched_list[queue].push_back(qe_length);
        end else if (qe_kind == QEV_APPEND) begin
          fail("append without a length");
        end
      end
      qe_ready <= ($urandom_range(99) < qe_ready_percent);

      // Commit the head length of each pop, which must come back on pc
      if (pop_valid && pop_ready) begin
        queue = pop_queue;
        pending[queue]++;
        pop_times.push_back(cycle);
        pop_wait_queue.push_back(queue);
        done_queue.push_back(queue);
        if (sched_list[queue].size() != 0) begin
          pop_wait_length.push_back(sched_list[queue][0]);
          done_length.push_back(sched_list[queue].pop_front());
        end else begin
          pop_wait_length.push_back(-1);
          done_length.push_back(-1);
        end
      end

      // Flush handshake, ahead of the pop choice so that a blocked queue is never chosen.
      // The acknowledge waits a cycle after the block, as a registered scheduler would.
      fq_block_ready <= 1'b0;
      if (ack_wait == 1) ack_wait = 2;
      if (fq_block_valid && !fq_block_ready && ack_wait == 0) begin
        fq_block_ready <= 1'b1;
        blocked[fq_block_queue] = 1'b1;
        ack_wait = 1;
        ack_queue = fq_block_queue;
      end
      if (ack_wait == 2 && pending[ack_queue] == 0 && !(pop_valid && pop_queue == ack_queue)) begin
        fq_ack_valid <= 1'b1;
        fq_ack_queue <= ack_queue;
        ack_wait = 0;
      end

      if (!pop_valid || pop_ready) begin
        pop_valid <= 1'b0;
        if (popping && $urandom_range(99) < pop_percent) begin
          automatic int start = $urandom_range(NQ - 1);
          queue = start;
          for (int step = 0; step < NQ; step++) begin
            queue = (start + step) % NQ;
            if (sched_list[queue].size() != 0 && !blocked[queue] && !held[queue]) break;
          end
          if (wild_pops && $urandom_range(99) < 5) begin
            // Only queues that get no traffic, so the model's lists stay right
            pop_valid <= 1'b1;
            pop_queue <= $urandom_range(NQ / 2, NQ - 1);
          end else if (sched_list[queue].size() != 0 && !blocked[queue] && !held[queue]) begin
            pop_valid <= 1'b1;
            pop_queue <= queue;
          end
        end
      end

      fq_resume_ready <= 1'b0;
      if (fq_resume_valid && !fq_resume_ready) begin
        fq_resume_ready <= 1'b1;
        if (pending[fq_resume_queue] != 0) fail("resume with a pop in flight");
        sched_list[fq_resume_queue].delete();
        blocked[fq_resume_queue] = 1'b0;
      end
    end
  end

  // Check copies, decrements and counter pulses
  always @(posedge clk) begin
    int queue;
    int position;
    if (!rst_n || dp_rst) begin
      pc_ready <= 1'b0;
      qd_ready <= 1'b0;
    end else begin
      if (pc_valid && pc_ready) begin
        queue = pc_queue;
        owed[queue]--;
        if (ref_record[queue].size() == 0) begin
          fail($sformatf("queue %0d sent a copy it never held", queue));
        end else if (pc_record != ref_record[queue][0] || pc_length != ref_length[queue][0]) begin
          fail($sformatf("queue %0d sent record %0d length %0d, expected record %0d length %0d",
                         queue, pc_record, pc_length, ref_record[queue][0], ref_length[queue][0]));
        end else begin
          void'(ref_record[queue].pop_front());
          void'(ref_length[queue].pop_front());
        end
        // Copies leave in pop order; only pops that will miss may stand before
        position = -1;
        for (int index = 0; index < done_queue.size(); index++) begin
          if (done_queue[index] == queue) begin
            position = index;
            break;
          end
          if (done_length[index] >= 0) break;
        end
        if (position < 0) begin
          fail($sformatf("copy of queue %0d out of pop order", queue));
        end else begin
          if (done_length[position] >= 0 && done_length[position] != pc_length) begin
            fail($sformatf("queue %0d: pop committed %0d bytes, copy has %0d", queue,
                           done_length[position], pc_length));
          end
          done_queue.delete(position);
          done_length.delete(position);
        end
        sent++;
      end
      pc_ready <= ($urandom_range(99) < pc_ready_percent);

      // Match removals at the head and dropped arrivals at the tail
      if (qd_valid && qd_ready) begin
        drops++;
        if (qd_reason != DROP_FLUSH) fail($sformatf("decrement reason %0d", qd_reason));
        queue = qd_queue;
        position = -1;
        for (int index = 0; index < ref_record[queue].size(); index++) begin
          if (ref_record[queue][index] == qd_record) begin
            position = index;
            break;
          end
        end
        if (position < 0) begin
          fail($sformatf("decrement of record %0d not held by queue %0d", qd_record, queue));
        end else begin
          if (!flushed[queue]) fail($sformatf("decrement for queue %0d, which is not flushed", queue));
          if (qd_length != ref_length[queue][position]) begin
            fail($sformatf("decrement of record %0d in queue %0d has length %0d, expected %0d",
                           qd_record, queue, qd_length, ref_length[queue][position]));
          end
          if (position == 0) removed++;
          else dropped_arrivals++;
          ref_record[queue].delete(position);
          ref_length[queue].delete(position);
        end
      end
      qd_ready <= ($urandom_range(99) < qd_ready_percent);

      if (ev_valid) begin
        counts++;
        if (ev_kind != `MTM_EV_ENQ && ev_kind != `MTM_EV_ENQ_MARKED)
          fail($sformatf("event kind %0d", ev_kind));
      end
      if (entry_free) begin
        frees++;
        in_use--;
      end
      if (fatal) fail("fatal raised");
    end
  end

  // Model admit's flag FIFO, which takes one change a frame and gives room while it will
  // hold at most one
  localparam int FLAG_DEPTH = 4;
  int flag_fill = 0;
  int flag_peak = 0;
  int flag_frame = 6;
  int flag_wait = 0;
  bit flag_stall = 1'b0;
  int flag_queue[$];
  bit flag_flush[$];
  bit flag_quarantine[$];

  always @(posedge clk) begin
    int fill_next;
    if (!rst_n || dp_rst) begin
      flag_fill = 0;
      flag_wait = 0;
      qf_room <= 1'b1;
    end else begin
      fill_next = flag_fill;
      if (qf_valid) begin
        if (flag_fill == FLAG_DEPTH) begin
          fail($sformatf("flag change of queue %0d pushed into a full FIFO", qf_queue));
        end else begin
          fill_next++;
          flag_queue.push_back(qf_queue);
          flag_flush.push_back(qf_flush);
          flag_quarantine.push_back(qf_quarantine);
        end
      end
      if (flag_wait != 0) begin
        flag_wait--;
      end else if (flag_fill != 0 && !flag_stall) begin
        fill_next--;
        flag_wait = flag_frame - 1;
      end
      flag_fill = fill_next;
      if (flag_fill > flag_peak) flag_peak = flag_fill;
      qf_room <= flag_fill <= FLAG_DEPTH - 3;
    end
  end

  // Host access
  task automatic host(input int op, input int field, input int index, output int code,
                      output longint result);
    @(posedge clk);
    host_req_valid <= 1'b1;
    host_req_table <= 4'd4;
    host_req_op    <= op;
    host_req_field <= field;
    host_req_index <= index;
    host_req_data  <= '0;
    do @(posedge clk); while (!host_req_ready);
    host_req_valid <= 1'b0;
    while (!host_rsp_valid) @(posedge clk);
    code   = host_rsp_code;
    result = host_rsp_data;
  endtask

  task automatic expect_host(input int op, input int field, input int index, input int code_expected,
                             input longint result_expected);
    int code;
    longint result;
    host(op, field, index, code, result);
    if (code != code_expected || (code == 0 && op == 0 && result != result_expected)) begin
      fail($sformatf("host op %0d field %0d index %0d: code %0d data %0d, expected %0d and %0d", op,
                     field, index, code, result, code_expected, result_expected));
    end
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_quiet(input int limit);
    int idle = 0;
    int waited = 0;
    while (idle < 40 && waited < limit) begin
      @(posedge clk);
      waited++;
      if (arrival_queue.size() == 0 && !eq_valid && !pop_valid && pop_wait_queue.size() == 0 &&
          !pc_valid && !qd_valid && !qe_valid && done_queue.size() == 0) begin
        idle++;
      end else begin
        idle = 0;
      end
    end
    if (waited >= limit) begin
      fail($sformatf("traffic did not settle (%0d arrivals, %0d pops and %0d copies waiting)",
                     arrival_queue.size(), pop_wait_queue.size(), done_queue.size()));
    end
  endtask

  // Compare every queue's state with the reference through QUEUE_STATE
  task automatic check_tables(input int first, input int last);
    for (int queue = first; queue <= last; queue++) begin
      longint bytes = 0;
      foreach (ref_length[queue][index]) bytes += ref_length[queue][index];
      expect_host(0, 0, queue, 0, ref_record[queue].size());
      expect_host(0, 1, queue, 0, bytes);
      expect_host(0, 2, queue, 0, flushed[queue]);
    end
  endtask

  task automatic drain_all(input int limit);
    popping = 1'b1;
    pop_percent = 100;
    wait_quiet(limit);
    for (int queue = 0; queue < NQ; queue++) begin
      if (ref_record[queue].size() != 0) fail($sformatf("queue %0d kept %0d copies", queue,
                                                        ref_record[queue].size()));
    end
    pop_percent = 50;
  endtask

  task automatic check_balance();
    wait_cycles(20);
    $display("[%0d] %s: %0d sent, %0d removed by flushes, %0d arrivals dropped, %0d pops missed",
             cycle, scenario, sent, removed, dropped_arrivals, misses);
    if (frees != sent + removed + dropped_arrivals) begin
      fail($sformatf("%0d entry returns for %0d sent, %0d removed, %0d dropped", frees, sent,
                     removed, dropped_arrivals));
    end
    if (drops != removed + dropped_arrivals) begin
      fail($sformatf("%0d flush decrements for %0d removed and %0d dropped", drops, removed,
                     dropped_arrivals));
    end
    // A flushed copy may have been linked or dropped, which only the count tells apart
    if (counts > accepted || counts < accepted - removed - dropped_arrivals) begin
      fail($sformatf("%0d copies counted of %0d accepted, %0d flushed", counts, accepted,
                     removed + dropped_arrivals));
    end
    if (in_use != 0) fail($sformatf("%0d entries still in use", in_use));
    if (dut.free_count != ENTRIES) fail($sformatf("free list holds %0d of %0d", dut.free_count, ENTRIES));
  endtask

  task automatic reset_models();
    for (int queue = 0; queue < NQ; queue++) begin
      ref_record[queue].delete();
      ref_length[queue].delete();
      sched_list[queue].delete();
      flushed[queue] = 0;
      blocked[queue] = 0;
      held[queue] = 0;
      pending[queue] = 0;
      owed[queue] = 0;
    end
    arrival_queue.delete();
    arrival_length.delete();
    pop_wait_queue.delete();
    pop_wait_length.delete();
    done_queue.delete();
    done_length.delete();
    ack_wait = 0;
    in_use = 0;
    sent = 0;
    removed = 0;
    dropped_arrivals = 0;
    counts = 0;
    drops = 0;
    frees = 0;
    accepted = 0;
    misses = 0;
  endtask

  task automatic wait_init();
    int waited = 0;
    while (!init_done) begin
      @(posedge clk);
      waited++;
      if (waited > ENTRIES + 2000) begin
        fail("init_done did not rise");
        break;
      end
    end
  endtask

  // Scenarios
  task automatic order_random(input string name, input int packets, input int queues,
                              input int burst);
    scenario = name;
    $display("[%0d] %s: %0d packets over %0d queues", cycle, scenario, packets, queues);
    for (int count = 0; count < packets; count++) begin
      enqueue($urandom_range(queues - 1) * 7 % NQ, $urandom_range(1, 9216));
      if ($urandom_range(99) >= burst) wait_cycles($urandom_range(1, 12));
      if (count % 500 == 250) begin
        pop_percent = $urandom_range(5, 100);
        pc_ready_percent = $urandom_range(20, 100);
        qe_ready_percent = $urandom_range(20, 100);
      end
    end
    pc_ready_percent = 80;
    qe_ready_percent = 90;
    drain_all(400000);
    check_balance();
  endtask

  // Offer enqueues and pops back to back, with every sink ready
  task automatic rate(input string name, input int queues, input int packets);
    real enq_rate;
    real pop_rate;
    scenario = name;
    $display("[%0d] %s: %0d packets over %0d queues", cycle, scenario, packets, queues);
    eq_percent = 100;
    pop_percent = 100;
    pc_ready_percent = 100;
    qe_ready_percent = 100;
    qd_ready_percent = 100;
    eq_times.delete();
    pop_times.delete();
    for (int count = 0; count < packets; count++) enqueue(60 + count % queues, 64);
    drain_all(400000);
    enq_rate = real'(eq_times[eq_times.size()-1] - eq_times[0]) / real'(eq_times.size() - 1);
    pop_rate = real'(pop_times[pop_times.size()-1] - pop_times[0]) / real'(pop_times.size() - 1);
    $display("[%0d] %s: %f cycles an enqueue, %f cycles a pop", cycle, scenario, enq_rate,
             pop_rate);
    if (enq_rate > 5.0 || pop_rate > 5.0) fail("one enqueue and one pop per 6 cycles not met");
    eq_percent = 80;
    pop_percent = 50;
    pc_ready_percent = 80;
    qe_ready_percent = 90;
    qd_ready_percent = 80;
    check_balance();
  endtask

  // Hold every event back and count the arrivals that still issue, then time the answer to
  // a pop that leaves its queue empty, which needs no entry read
  task automatic event_room();
    int taken;
    longint latency;
    scenario = "events held back";
    $display("[%0d] %s: 8 arrivals to empty queues while qe_ready is low", cycle, scenario);
    popping = 1'b0;
    eq_percent = 100;
    qe_ready_percent = 0;
    wait_cycles(4);
    taken = accepted;
    for (int index = 0; index < 8; index++) enqueue(100 + index, 64 + index);
    wait_cycles(60);
    taken = accepted - taken;
    $display("[%0d] %s: %0d arrivals issued", cycle, scenario, taken);
    if (taken < 5) begin
      fail($sformatf("%0d arrivals issued while events were held, at least 5 expected", taken));
    end
    qe_ready_percent = 100;
    drain_all(100000);

    // Time a lone pop from its issue to its answer
    popping = 1'b0;
    enqueue(120, 64);
    wait_quiet(10000);
    pop_times.delete();
    answer_times.delete();
    pop_percent = 100;
    popping = 1'b1;
    wait_quiet(10000);
    latency = answer_times[0] - pop_times[0];
    $display("[%0d] %s: a lone pop answered %0d cycles after it issued", cycle, scenario, latency);
    if (latency > 4) fail($sformatf("lone pop answered after %0d cycles, at most 4 expected", latency));
    eq_percent = 80;
    pop_percent = 50;
    qe_ready_percent = 90;
    check_balance();
  endtask

  task automatic fill_and_hold();
    scenario = "queue depth";
    $display("[%0d] %s: copies held in two queues, then table reads", cycle, scenario);
    popping = 1'b0;
    for (int count = 0; count < 300 && count < ENTRIES / 4; count++) begin
      enqueue(17, 64 + count);
      enqueue(200, 9216 - count);
    end
    wait_quiet(100000);
    check_tables(16, 18);
    check_tables(199, 201);
    popping = 1'b1;
    drain_all(400000);
    check_tables(17, 17);
    check_balance();
  endtask

  // Flush while a pop of the queue is in flight and an arrival comes, then resume
  task automatic flush_case(input int queue, input bit with_traffic);
    int code;
    longint result;
    scenario = with_traffic ? "flush under traffic" : "flush of an idle queue";
    $display("[%0d] %s: queue %0d", cycle, scenario, queue);
    // Build a backlog, then let pops race the flush when traffic runs
    held[queue] = 1'b1;
    for (int count = 0; count < 20; count++) enqueue(queue, $urandom_range(64, 2000));
    wait_cycles(with_traffic ? 60 : 400);
    held[queue] = !with_traffic;
    fork
      begin
        flushed[queue] = 1'b1;
        host(2, 0, queue, code, result);
        if (code != 0) fail($sformatf("FLUSH returned %0d", code));
      end
      begin
        wait_cycles($urandom_range(0, 6));
        enqueue(queue, 500);
        enqueue(queue, 700);
      end
    join
    held[queue] = 1'b0;
    expect_host(0, 2, queue, 0, 1);

    // Retry RESUME, which is refused while copies remain
    host(3, 0, queue, code, result);
    if (code != 0 && code != 1) fail($sformatf("RESUME returned %0d", code));
    while (code == 1) begin
      wait_cycles(20);
      host(3, 0, queue, code, result);
    end
    if (code != 0) fail($sformatf("RESUME returned %0d", code));

    // Let decrements still in the output FIFO drain
    while (qd_valid) @(posedge clk);
    wait_cycles(4);
    while (qd_valid) @(posedge clk);
    flushed[queue] = 1'b0;
    if (!with_traffic) begin
      if (ref_record[queue].size() != 0) begin
        fail($sformatf("RESUME accepted with %0d copies held", ref_record[queue].size()));
      end
      expect_host(0, 0, queue, 0, 0);
    end
    expect_host(0, 2, queue, 0, 0);

    // Queue arrivals after the resume normally
    for (int count = 0; count < 10; count++) enqueue(queue, $urandom_range(64, 2000));
  endtask

  task automatic flush_scenarios();
    flush_case(33, 1'b0);
    drain_all(200000);
    check_balance();
    scenario = "flush under traffic";
    fork
      begin
        for (int count = 0; count < 3000; count++) begin
          enqueue($urandom_range(0, 40), $urandom_range(1, 3000));
          if ($urandom_range(3) == 0) wait_cycles($urandom_range(1, 6));
        end
      end
      begin
        for (int round = 0; round < 12; round++) begin
          flush_case($urandom_range(0, 40), 1'b1);
          wait_cycles($urandom_range(50, 400));
        end
      end
    join
    drain_all(400000);
    check_balance();
  endtask

  // Arrivals at a flushed queue, empty and behind a held backlog
  task automatic refused_arrivals(input int queue);
    int code;
    int drops_before = drops;
    longint result;
    scenario = "refused arrival length";
    $display("[%0d] %s: queue %0d", cycle, scenario, queue);
    flushed[queue] = 1'b1;
    host(2, 0, queue, code, result);
    if (code != 0) fail($sformatf("FLUSH returned %0d", code));
    enqueue(queue, 1000);
    enqueue(queue, 3000);
    enqueue(queue, 64);
    wait_quiet(10000);
    if (drops != drops_before + 3) fail($sformatf("%0d of 3 arrivals dropped", drops - drops_before));
    expect_host(3, 0, queue, 0, 0);
    flushed[queue] = 1'b0;

    // Refuse arrivals at a queue whose head is longer than each of them
    held[queue] = 1'b1;
    enqueue(queue, 9000);
    enqueue(queue, 8000);
    wait_quiet(10000);
    flushed[queue] = 1'b1;
    fork
      host(2, 0, queue, code, result);
      begin
        wait_cycles($urandom_range(0, 4));
        enqueue(queue, 200);
        enqueue(queue, 300);
      end
    join
    if (code != 0) fail($sformatf("FLUSH returned %0d", code));
    wait_quiet(10000);
    held[queue] = 1'b0;
    if (ref_record[queue].size() != 0) fail($sformatf("%0d copies left", ref_record[queue].size()));
    expect_host(3, 0, queue, 0, 0);
    flushed[queue] = 1'b0;
    $display("[%0d] %s: %0d decrements, each with its own length", cycle, scenario,
             drops - drops_before);
    check_balance();
  endtask

  // Quarantine many queues back to back while admit takes no flag change, with traffic,
  // FLUSH and RESUME on other queues. Every change must arrive once and in order.
  task automatic flag_burst();
    int quarantines = 0;
    int code;
    longint result;
    scenario = "flag changes in a burst";
    $display("[%0d] %s: 64 quarantines, admit stalled for 400 cycles", cycle, scenario);
    flag_queue.delete();
    flag_flush.delete();
    flag_quarantine.delete();
    flag_peak = 0;
    flag_stall = 1'b1;
    flag_frame = 12;
    fork
      begin
        for (int queue = 0; queue < 64; queue++) begin
          qr_valid <= 1'b1;
          qr_queue <= queue;
          do @(posedge clk); while (!qr_ready);
        end
        qr_valid <= 1'b0;
      end
      begin
        for (int count = 0; count < 300; count++) begin
          enqueue($urandom_range(100, 140), $urandom_range(64, 2000));
          if ($urandom_range(3) == 0) wait_cycles(1);
        end
      end
      begin
        wait_cycles(400);
        flag_stall = 1'b0;
      end
    join
    flush_case(150, 1'b0);
    drain_all(200000);
    wait_cycles(2000);
    scenario = "flag changes in a burst";

    // Check the changes: one quarantine a queue in issue order, then FLUSH and RESUME
    foreach (flag_queue[index]) begin
      if (flag_quarantine[index]) begin
        if (flag_queue[index] != quarantines) begin
          fail($sformatf("quarantine %0d reached admit for queue %0d", quarantines,
                         flag_queue[index]));
        end
        quarantines++;
      end
    end
    if (quarantines != 64) fail($sformatf("%0d of 64 quarantines reached admit", quarantines));
    if (flag_queue.size() != 66) fail($sformatf("%0d flag changes for 66", flag_queue.size()));
    if (flag_peak < 3) fail($sformatf("flag FIFO peaked at %0d", flag_peak));
    for (int queue = 0; queue < 64; queue += 9) begin
      expect_host(0, 2, queue, 0, 2);
    end
    $display("[%0d] %s: %0d changes in order, FIFO peak %0d", cycle, scenario,
             flag_queue.size(), flag_peak);
    check_balance();

    // Clear the quarantines
    pulse_datapath_reset();
    wait_cycles(2);
    wait_init();
    flag_frame = 6;
  endtask

  // Count uncorrectable entry words met by pops and removals
  int entry_errors = 0;
  always @(posedge clk) begin
    if (entry_error_valid) entry_errors++;
  end

  // Spoil the entry word that links the second copy of a held queue to the third, then
  // let a pop or a removal meet it. The queue must be quarantined once, and keep every
  // copy from the second on.
  task automatic uncorrectable_entry(input int queue, input bit by_removal);
    int code;
    int errors_before;
    int drops_before;
    int sent_before;
    int changes;
    longint result;
    longint bytes = 0;
    scenario = by_removal ? "uncorrectable entry met by a removal" :
        "uncorrectable entry met by a pop";
    $display("[%0d] %s: queue %0d", cycle, scenario, queue);
    held[queue] = 1'b1;
    enqueue(queue, 100);
    enqueue(queue, 200);
    wait_quiet(10000);
    @(negedge clk);
    inject_arm = 1'b1;
    enqueue(queue, 300);
    while (!inject_done) @(posedge clk);
    @(negedge clk);
    inject_arm = 1'b0;
    enqueue(queue, 400);
    enqueue(queue, 500);
    wait_quiet(10000);
    expect_host(0, 0, queue, 0, 5);

    // Meet the word
    errors_before = entry_errors;
    drops_before = drops;
    sent_before = sent;
    flag_queue.delete();
    flag_flush.delete();
    flag_quarantine.delete();
    expect_miss = 1'b1;
    if (by_removal) begin
      flushed[queue] = 1'b1;
      host(2, 0, queue, code, result);
      if (code != 0) fail($sformatf("FLUSH returned %0d", code));
    end else begin
      held[queue] = 1'b0;
    end
    wait_quiet(10000);
    wait_cycles(200);
    if (entry_errors != errors_before + 1) begin
      fail($sformatf("%0d reads of the uncorrectable word", entry_errors - errors_before));
    end
    if (by_removal && (drops != drops_before + 1 || sent != sent_before)) begin
      fail($sformatf("removal took %0d copies and sent %0d", drops - drops_before,
                     sent - sent_before));
    end
    if (!by_removal && (sent != sent_before + 1 || drops != drops_before)) begin
      fail($sformatf("pops sent %0d copies and dropped %0d", sent - sent_before,
                     drops - drops_before));
    end
    changes = 0;
    foreach (flag_queue[index]) begin
      if (flag_queue[index] == queue && flag_quarantine[index] && !flag_flush[index]) changes++;
      if (flag_queue[index] == queue && flag_quarantine[index] && flag_flush[index] &&
          by_removal) begin
        changes++;
      end
    end
    if (changes != 1) fail($sformatf("%0d quarantine changes reached admit", changes));

    // Check that the queue keeps the copies from the second on
    if (ref_record[queue].size() != 4) begin
      fail($sformatf("reference holds %0d copies", ref_record[queue].size()));
    end
    foreach (ref_length[queue][index]) bytes += ref_length[queue][index];
    expect_host(0, 0, queue, 0, 4);
    expect_host(0, 1, queue, 0, bytes);
    expect_host(0, 2, queue, 0, by_removal ? 3 : 2);

    // FLUSH removes nothing, and RESUME clears the flushed flag only
    flushed[queue] = 1'b1;
    host(2, 0, queue, code, result);
    if (code != 0) fail($sformatf("FLUSH of the quarantined queue returned %0d", code));
    wait_quiet(10000);
    wait_cycles(100);
    expect_host(0, 0, queue, 0, 4);
    expect_host(0, 2, queue, 0, 3);
    host(3, 0, queue, code, result);
    if (code != 0) fail($sformatf("RESUME of the quarantined queue returned %0d", code));
    expect_host(0, 0, queue, 0, 4);
    expect_host(0, 1, queue, 0, bytes);
    expect_host(0, 2, queue, 0, 2);
    if (drops != drops_before + by_removal) fail("a copy was removed from the quarantined queue");
    if (entry_errors != errors_before + 1) fail("the uncorrectable word was read again");
    expect_miss = 1'b0;
    $display("[%0d] %s: quarantined once, 4 copies kept through FLUSH and RESUME", cycle,
             scenario);

    // Clear the quarantine
    pulse_datapath_reset();
    wait_cycles(2);
    wait_init();
  endtask

  // Stop the datapath for a soft reset while a flush removes a long backlog. Removal must
  // pause within the copies already in flight, so that the decrements stop.
  task automatic removal_at_stop(input int queue);
    int code;
    int drops_stopped;
    int copies = ENTRIES / 2 < 300 ? ENTRIES / 2 : 300;
    longint result;
    scenario = "removal paused at a datapath stop";
    $display("[%0d] %s: %0d copies in queue %0d", cycle, scenario, copies, queue);
    held[queue] = 1'b1;
    for (int count = 0; count < copies; count++) enqueue(queue, 64);
    wait_quiet(20000);
    flushed[queue] = 1'b1;
    host(2, 0, queue, code, result);
    if (code != 0) fail($sformatf("FLUSH returned %0d", code));
    @(negedge clk);
    dp_stop = 1'b1;
    wait_cycles(30);
    if (qd_valid) fail("decrements still offered 30 cycles after the stop");
    drops_stopped = drops;
    wait_cycles(500);
    if (drops != drops_stopped || qd_valid) begin
      fail($sformatf("%0d copies removed while the datapath stopped", drops - drops_stopped));
    end
    if (ref_record[queue].size() < copies - 10) begin
      fail($sformatf("only %0d copies left at the stop", ref_record[queue].size()));
    end
    $display("[%0d] %s: %0d removed before the stop, %0d left for the reset", cycle, scenario,
             drops_stopped, ref_record[queue].size());
    pulse_datapath_reset();
    @(negedge clk);
    dp_stop = 1'b0;
    wait_cycles(2);
    wait_init();
    check_tables(queue, queue);
  endtask

  task automatic host_errors();
    scenario = "host codes";
    $display("[%0d] %s", cycle, scenario);
    expect_host(0, 3, 5, 5, 0);
    expect_host(1, 0, 5, 5, 0);
    expect_host(7, 0, 5, 4, 0);
    expect_host(0, 0, 300, 3, 0);
    expect_host(3, 0, 5, 0, 0);
  endtask

  task automatic bad_table();
    int code;
    longint result;
    @(posedge clk);
    host_req_valid <= 1'b1;
    host_req_table <= 4'd2;
    host_req_op    <= 4'd0;
    host_req_index <= 0;
    do @(posedge clk); while (!host_req_ready);
    host_req_valid <= 1'b0;
    while (!host_rsp_valid) @(posedge clk);
    if (host_rsp_code != 2) fail($sformatf("other table returned %0d", host_rsp_code));
  endtask

  task automatic missed_pops();
    scenario = "pops of empty queues";
    $display("[%0d] %s", cycle, scenario);
    expect_miss = 1'b1;
    wild_pops = 1;
    for (int count = 0; count < 400; count++) begin
      enqueue($urandom_range(0, 15), $urandom_range(1, 200));
      wait_cycles($urandom_range(1, 10));
    end
    drain_all(200000);
    wild_pops = 0;
    wait_quiet(10000);
    if (misses == 0) fail("no pop missed");
    expect_miss = 1'b0;
    check_balance();
  endtask

  // Log host responses and datapath resets by cycle
  int host_responses = 0;
  longint response_cycle = 0;
  longint reset_cycle = 0;
  longint taken_cycle = 0;

  always @(posedge clk) begin
    if (host_req_valid && host_req_ready) taken_cycle = cycle;
    if (host_rsp_valid) begin
      host_responses++;
      response_cycle = cycle;
    end
    if (dp_rst) reset_cycle = cycle;
  end

  task automatic pulse_datapath_reset();
    @(posedge clk);
    dp_rst <= 1'b1;
    @(posedge clk);
    dp_rst <= 1'b0;
    reset_models();
  endtask

  // Start a host command in the background and collect its answer
  int background_code;
  bit background_done;

  task automatic host_background(input int op, input int index);
    background_done = 1'b0;
    fork
      begin
        longint result;
        host(op, 0, index, background_code, result);
        background_done = 1'b1;
      end
    join_none
  endtask

  // The command must end with BUSY in the cycle after dp_rst, and the queues must come
  // back empty and unflagged with every entry free
  task automatic expect_cut_command(input int queue, input int responses);
    int waited = 0;
    while (!background_done && waited < 20) begin
      @(posedge clk);
      waited++;
    end
    wait_cycles(2);
    if (host_responses != responses + 1) begin
      fail($sformatf("%0d answers to the cut command", host_responses - responses));
    end
    if (!background_done) begin
      fail("no answer after the datapath reset");
    end else begin
      if (background_code != 1) fail($sformatf("cut command returned %0d", background_code));
      if (response_cycle != reset_cycle + 1) begin
        fail($sformatf("answer %0d cycles after dp_rst", response_cycle - reset_cycle));
      end
    end
    wait_init();
    if (dut.free_count != ENTRIES) fail($sformatf("free list holds %0d of %0d", dut.free_count,
                                                  ENTRIES));
    check_tables(queue - 1, queue + 1);
    pc_ready_percent = 80;
    qe_ready_percent = 90;
  endtask

  // A FLUSH whose acknowledge waits for a pop that the full copy output never answers
  task automatic flush_cut_by_reset(input int queue);
    int responses;
    scenario = "FLUSH pending at a datapath reset";
    $display("[%0d] %s: queue %0d", cycle, scenario, queue);
    pc_ready_percent = 0;
    for (int count = 0; count < 12; count++) enqueue(queue, $urandom_range(64, 9216));
    wait_cycles(300);
    if (!(pop_valid && !pop_ready && pop_queue == queue)) fail("no pop waiting for the output");
    flushed[queue] = 1'b1;
    host_background(2, queue);
    wait_cycles(300);
    if (background_done) fail($sformatf("FLUSH returned %0d with a pop unanswered",
                                        background_code));
    if (!fq_block_ready && ack_wait != 2) fail("scheduler model not waiting to acknowledge");
    responses = host_responses;
    pulse_datapath_reset();
    expect_cut_command(queue, responses);
    $display("[%0d] %s: BUSY in the cycle after dp_rst, init done again", cycle, scenario);
  endtask

  // A RESUME that waits for events the scheduler does not take
  task automatic resume_cut_by_reset(input int queue);
    int code;
    int responses;
    longint result;
    scenario = "RESUME pending at a datapath reset";
    $display("[%0d] %s: queue %0d", cycle, scenario, queue);
    flushed[queue] = 1'b1;
    host(2, 0, queue, code, result);
    if (code != 0) fail($sformatf("FLUSH returned %0d", code));
    wait_cycles(50);
    qe_ready_percent = 0;
    for (int count = 0; count < 8; count++) enqueue(queue + 1, $urandom_range(64, 2000));
    wait_cycles(100);
    if (!qe_valid) fail("no event waiting for the scheduler");
    host_background(3, queue);
    wait_cycles(200);
    if (background_done) fail($sformatf("RESUME returned %0d with events waiting",
                                        background_code));
    responses = host_responses;
    pulse_datapath_reset();
    expect_cut_command(queue, responses);
    $display("[%0d] %s: BUSY in the cycle after dp_rst, init done again", cycle, scenario);
  endtask

  // Offer a read a few cycles either side of dp_rst. It gets exactly one answer.
  task automatic read_around_reset();
    scenario = "read offered around a datapath reset";
    $display("[%0d] %s", cycle, scenario);
    for (int offset = -3; offset <= 2; offset++) begin
      int responses;
      wait_cycles(2);
      responses = host_responses;
      if (offset < 0) begin
        host_background(0, 7);
        wait_cycles(-offset);
        pulse_datapath_reset();
      end else begin
        fork
          pulse_datapath_reset();
          begin
            wait_cycles(offset);
            host_background(0, 7);
          end
        join
      end
      wait_cycles(20);
      if (!background_done) fail($sformatf("read at offset %0d not answered", offset));
      else if (background_code != 0 && background_code != 1) begin
        fail($sformatf("read at offset %0d returned %0d", offset, background_code));
      end
      if (host_responses != responses + 1) begin
        fail($sformatf("read at offset %0d got %0d answers", offset, host_responses - responses));
      end
      wait_init();
    end
    $display("[%0d] %s: one answer at each offset from -3 to 2", cycle, scenario);
    check_tables(6, 8);
  endtask

  task automatic reset_in_traffic();
    scenario = "datapath reset in traffic";
    $display("[%0d] %s", cycle, scenario);
    fork
      begin
        for (int count = 0; count < 2000; count++) begin
          enqueue($urandom_range(NQ - 1), $urandom_range(1, 9216));
          if ($urandom_range(1) == 0) wait_cycles(1);
        end
      end
    join_none
    wait_cycles(1500);
    disable fork;
    @(posedge clk);
    dp_rst <= 1'b1;
    $display("[%0d] dp_rst at %0t", cycle, $time);
    @(posedge clk);
    dp_rst <= 1'b0;
    reset_models();
    @(posedge clk);
    if (init_done) fail("init_done high right after the datapath reset");
    expect_host(0, 0, 1, 1, 0);
    wait_init();
    scenario = "after datapath reset";
    check_tables(0, 3);
    order_random("order after datapath reset", 1500, 32, 70);
  endtask

  // Offer reads while spaced arrivals to another queue request every issue slot and
  // none of the cycles between. An arrival that just issued must give the next slot to
  // the host, so a read may wait for one arrival at most.
  task automatic reads_between_arrivals(input int queue);
    int code;
    longint result;
    longint quiet = 0;
    longint latency;
    longint worst = 0;
    scenario = "reads between spaced arrivals";
    $display("[%0d] %s: queue %0d", cycle, scenario, queue);

    // Time reads without traffic, in both phases of the issue slot
    for (int offset = 0; offset < 2; offset++) begin
      wait_cycles(offset);
      host(0, 0, queue, code, result);
      wait_cycles(1);
      if (response_cycle - taken_cycle > quiet) quiet = response_cycle - taken_cycle;
    end

    // Race each read against a train of arrivals, starting it a few cycles in
    popping = 1'b0;
    eq_percent = 100;
    eq_spaced = 1'b1;
    qe_ready_percent = 100;
    for (int offset = 0; offset < 8; offset++) begin
      for (int count = 0; count < 12; count++) enqueue(queue + 1, 64 + count);
      wait_cycles(offset);
      host(0, 0, queue, code, result);
      wait_cycles(1);
      if (code != 0) fail($sformatf("READ between arrivals returned %0d", code));
      latency = response_cycle - taken_cycle;
      if (latency > worst) worst = latency;
      if (latency > quiet + 2) begin
        fail($sformatf("READ answered after %0d cycles between arrivals, %0d without", latency,
                       quiet));
      end
      popping = 1'b1;
      drain_all(10000);
      popping = 1'b0;
    end
    eq_spaced = 1'b0;
    eq_percent = 80;
    qe_ready_percent = 90;
    popping = 1'b1;
    $display("[%0d] %s: answered within %0d cycles, %0d without arrivals", cycle, scenario,
             worst, quiet);
    check_balance();
  endtask

  initial begin
    rst_n = 1'b0;
    dp_rst = 1'b0;
    dp_stop = 1'b0;
    host_req_valid = 1'b0;
    host_req_table = 4'd4;
    host_req_op = '0;
    host_req_field = '0;
    host_req_index = '0;
    host_req_data = '0;
    fq_ack_valid = 1'b0;
    fq_ack_queue = '0;
    eq_queue = '0;
    eq_record = '0;
    eq_length = '0;
    pop_queue = '0;
    qr_valid = 1'b0;
    qr_queue = '0;
    inject_arm = 1'b0;
    reset_models();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    scenario = "initialization";
    expect_host(0, 0, 0, 1, 0);
    wait_init();
    $display("[%0d] initialization done, %0d entries", cycle, ENTRIES);
    check_tables(0, 2);

    host_errors();
    bad_table();
    refused_arrivals(44);
    order_random("order, few queues, bursts", 3000, 4, 90);
    order_random("order, one queue, bursts", 1500, 1, 95);
    order_random("order, many queues", 3000, 64, 50);
    rate("rate, one queue", 1, 2000);
    rate("rate, many queues", 40, 3000);
    fill_and_hold();
    event_room();
    missed_pops();
    flush_scenarios();
    flag_burst();
    uncorrectable_entry(70, 1'b0);
    uncorrectable_entry(71, 1'b1);
    removal_at_stop(80);
    reset_in_traffic();
    flush_cut_by_reset(90);
    resume_cut_by_reset(120);
    read_around_reset();
    flush_scenarios();
    reads_between_arrivals(130);

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("%0d errors", errors);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
