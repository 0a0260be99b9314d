// Scheduler test

`timescale 1ns / 1ps

module mtm_sched_tb;

  localparam int QUEUE_W = 8;
  localparam int BEAM_W = 5;
  localparam int CLASS_W = QUEUE_W - BEAM_W;
  localparam int NQ = 1 << QUEUE_W;
  localparam int NB = 1 << BEAM_W;
  localparam int NC = 1 << CLASS_W;
  localparam int LEN_W = 14;
  localparam int MAX_PKT = 9216;
  localparam int WATCHDOG = 3000000;

  localparam int QEV_APPEND = 0;
  localparam int QEV_POP_DONE = 1;
  localparam int QEV_POP_MISS = 2;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  // DUT ports
  logic                rst_n;
  logic                dp_rst;
  wire                 init_done;
  logic [      NB-1:0] xoff;
  logic [      NQ-1:0] sh_queue_ok;
  logic [      NB-1:0] sh_cir_ok;
  logic [      NB-1:0] sh_pir_ok;
  logic                sh_link_ok;
  wire                 dc_valid;
  wire  [ QUEUE_W-1:0] dc_queue;
  wire  [   LEN_W-1:0] dc_length;
  logic                qq_valid;
  logic [ QUEUE_W-1:0] qq_queue;
  logic                commit_pulse;
  wire                 shadow_busy;
  wire                 pop_valid;
  logic                pop_ready;
  wire  [ QUEUE_W-1:0] pop_queue;
  logic                qe_valid;
  wire                 qe_ready;
  logic [ QUEUE_W-1:0] qe_queue;
  logic [         1:0] qe_kind;
  logic [   LEN_W-1:0] qe_length;
  logic                qe_length_valid;
  logic                fq_block_valid;
  wire                 fq_block_ready;
  logic [ QUEUE_W-1:0] fq_block_queue;
  wire                 fq_ack_valid;
  wire  [ QUEUE_W-1:0] fq_ack_queue;
  logic                fq_resume_valid;
  wire                 fq_resume_ready;
  logic [ QUEUE_W-1:0] fq_resume_queue;
  logic                ob_valid;
  logic [  BEAM_W-1:0] ob_beam;
  logic [         4:0] ob_bytes;
  logic                sc_valid;
  logic [  BEAM_W-1:0] sc_beam;
  logic [   LEN_W-1:0] sc_length;
  logic [   LEN_W-1:0] sc_sent;
  logic                host_req_valid;
  wire                 host_req_ready;
  logic [         3:0] host_req_table;
  logic [         3:0] host_req_op;
  logic [         7:0] host_req_field;
  logic [        15:0] host_req_index;
  logic [        63:0] host_req_data;
  wire                 host_rsp_valid;
  wire  [         3:0] host_rsp_code;
  wire  [        63:0] host_rsp_data;

  mtm_sched #(
      .QUEUE_W(QUEUE_W),
      .BEAM_W (BEAM_W)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .dp_rst         (dp_rst),
      .init_done      (init_done),
      .xoff           (xoff),
      .sh_queue_ok    (sh_queue_ok),
      .sh_cir_ok      (sh_cir_ok),
      .sh_pir_ok      (sh_pir_ok),
      .sh_link_ok     (sh_link_ok),
      .dc_valid       (dc_valid),
      .dc_queue       (dc_queue),
      .dc_length      (dc_length),
      .qq_valid       (qq_valid),
      .qq_queue       (qq_queue),
      .commit_pulse   (commit_pulse),
      .shadow_busy    (shadow_busy),
      .pop_valid      (pop_valid),
      .pop_ready      (pop_ready),
      .pop_queue      (pop_queue),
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
      .ob_valid       (ob_valid),
      .ob_beam        (ob_beam),
      .ob_bytes       (ob_bytes),
      .sc_valid       (sc_valid),
      .sc_beam        (sc_beam),
      .sc_length      (sc_length),
      .sc_sent        (sc_sent),
      .host_req_valid (host_req_valid),
      .host_req_ready (host_req_ready),
      .host_req_table (host_req_table),
      .host_req_op    (host_req_op),
      .host_req_field (host_req_field),
      .host_req_index (host_req_index),
      .host_req_data  (host_req_data),
      .host_rsp_valid (host_rsp_valid),
      .host_rsp_code  (host_rsp_code),
      .host_rsp_data  (host_rsp_data)
  );

  // Bookkeeping
  int errors = 0;
  longint cycle = 0;
  string scenario = "reset";

  task automatic fail(input string text);
    errors++;
    $error("[%0d] %s: %s", cycle, scenario, text);
  endtask

  function automatic int beam_of(input int queue);
    return queue >> CLASS_W;
  endfunction

  function automatic int class_of(input int queue);
    return queue % NC;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $error("watchdog expired in %s", scenario);
      $display("TEST FAILED");
      $finish;
    end
  end

  // Queue manager model
  int lists[NQ][$];
  bit flagged[NQ];
  int arrival_queue[$];
  int arrival_length[$];
  int pop_wait_queue[$];
  longint pop_wait_time[$];
  int event_queue[$];
  int event_kind[$];
  int event_length[$];
  bit event_length_valid[$];
  int unprocessed[NQ];
  int pop_latency = 4;
  int pop_ready_percent = 90;
  int event_percent = 90;
  int command_percent = 100;
  int misses = 0;
  int allow_miss = 0;

  // Scheduler's view, from the events it took and the pops it made
  int view_count[NQ];
  int view_pending[NQ];
  bit view_blocked[NQ];
  longint view_since[NQ];

  // Deq model
  int copy_queue[$];
  int copy_length[$];
  int deq_stall_percent = 0;
  int age_drop_percent = 0;
  int abort_percent = 0;
  int sending = 0;
  int send_queue;
  int send_length;
  int send_sent;
  int send_abort_at;
  longint sent_bytes[NQ];
  int sent_packets[NQ];

  // Checks at each decision
  int unfinished[NB];
  logic [NB-1:0] xoff_seen;
  int decisions[NB][$];
  int decision_lengths[NB][$];
  longint decision_time[$];
  int decision_beam[$];
  int decision_length[$];
  bit view_quarantined[NQ];
  logic [NQ-1:0] ok_last[3];
  wire [NQ-1:0] ok_steady = sh_queue_ok & ok_last[0] & ok_last[1] & ok_last[2];
  longint total_decisions = 0;

  task automatic enqueue(input int queue, input int length);
    arrival_queue.push_back(queue);
    arrival_length.push_back(length);
  endtask

  always @(posedge clk) begin
    int queue;
    int length;
    int beam;
    int class_index;
    int position;
    bit took_event;

    if (!rst_n || dp_rst) begin
      qe_valid  <= 1'b0;
      pop_ready <= 1'b0;
    end else begin
      // Check each decision against what the scheduler knew then. The commit strobe
      // inside the scheduler times it, because a pop may then wait in its output FIFO.
      if (dut.commit_fire) begin
        queue = dut.commit_queue;
        beam = beam_of(queue);
        class_index = class_of(queue);
        position = unprocessed[queue];
        if (position >= lists[queue].size() || view_count[queue] == 0) begin
          fail($sformatf("pop of queue %0d with no known packet", queue));
          length = 0;
        end else begin
          length = lists[queue][position];
        end
        if (unfinished[beam] + length > MAX_PKT) begin
          fail($sformatf("beam %0d: %0d unfinished bytes plus %0d", beam, unfinished[beam], length));
        end
        if (xoff_seen[beam]) begin
          fail($sformatf("beam %0d chosen while its xoff was registered", beam));
        end
        if (view_blocked[queue]) begin
          fail($sformatf("queue %0d chosen while blocked", queue));
        end
        if (view_quarantined[queue]) begin
          fail($sformatf("queue %0d chosen after its quarantine", queue));
        end
        if (!sh_queue_ok[queue] && ok_last[0][queue] == 1'b0) begin
          fail($sformatf("queue %0d chosen without rate tokens", queue));
        end
        // A higher class that became backlogged in the grant or capture cycle of the
        // decision leaves it standing
        for (int higher = 0; higher < 2 && higher < class_index; higher++) begin
          automatic int other = beam * NC + higher;
          if (!view_blocked[other] && !view_quarantined[other] && ok_steady[other] &&
              (view_count[other] > 0 || view_pending[other] > 1) &&
              view_since[other] < cycle - 2) begin
            fail($sformatf("queue %0d chosen while queue %0d is backlogged", queue, other));
          end
        end
        unprocessed[queue]++;
        unfinished[beam] += length;
        view_count[queue]--;
        view_pending[queue]++;
        decisions[beam].push_back(queue);
        decision_lengths[beam].push_back(length);
        decision_time.push_back(cycle);
        decision_beam.push_back(beam);
        decision_length.push_back(length);
        total_decisions++;
      end
      xoff_seen <= xoff;
      ok_last[0] <= sh_queue_ok;
      ok_last[1] <= ok_last[0];
      ok_last[2] <= ok_last[1];

      // Lower the beam counts as the scheduler does from the next cycle
      if (ob_valid) unfinished[ob_beam] -= ob_bytes;
      if (sc_valid) unfinished[sc_beam] -= (sc_length - sc_sent);

      // Take pops
      if (pop_valid && pop_ready) begin
        pop_wait_queue.push_back(pop_queue);
        pop_wait_time.push_back(cycle);
      end
      pop_ready <= ($urandom_range(99) < pop_ready_percent);

      // Follow the events the scheduler took
      took_event = qe_valid && qe_ready;
      if (took_event) begin
        queue = qe_queue;
        if (view_count[queue] == 0 && view_pending[queue] < 2) view_since[queue] = cycle;
        if (qe_kind == QEV_POP_DONE || qe_kind == QEV_POP_MISS) begin
          view_pending[queue]--;
        end
        if (qe_kind == QEV_POP_MISS) begin
          view_count[queue] = 0;
        end else if (qe_length_valid) begin
          view_count[queue]++;
        end
        event_queue.delete(0);
        event_kind.delete(0);
        event_length.delete(0);
        event_length_valid.delete(0);
      end

      // Process one command a cycle, a pop that has waited long enough before an arrival
      if ($urandom_range(99) < command_percent) begin
        if (pop_wait_queue.size() != 0 && cycle - pop_wait_time[0] >= pop_latency) begin
          queue = pop_wait_queue.pop_front();
          void'(pop_wait_time.pop_front());
          unprocessed[queue]--;
          event_queue.push_back(queue);
          if (lists[queue].size() == 0 || flagged[queue]) begin
            misses++;
            if (!allow_miss) fail($sformatf("pop of queue %0d missed", queue));
            event_kind.push_back(QEV_POP_MISS);
            event_length.push_back(0);
            event_length_valid.push_back(1'b0);
          end else begin
            length = lists[queue].pop_front();
            event_kind.push_back(QEV_POP_DONE);
            event_length.push_back(lists[queue].size() >= 2 ? lists[queue][1] : 0);
            event_length_valid.push_back(lists[queue].size() >= 2);
            copy_queue.push_back(queue);
            copy_length.push_back(length);
          end
        end else if (arrival_queue.size() != 0) begin
          queue = arrival_queue.pop_front();
          length = arrival_length.pop_front();
          if (!flagged[queue]) begin
            lists[queue].push_back(length);
            if (lists[queue].size() <= 2) begin
              event_queue.push_back(queue);
              event_kind.push_back(QEV_APPEND);
              event_length.push_back(length);
              event_length_valid.push_back(1'b1);
            end
          end
        end
      end

      // Present the next event, holding it until taken
      if (qe_valid && !took_event) begin
        qe_valid <= 1'b1;
      end else begin
        position = took_event ? 1 : 0;
        if (event_queue.size() > 0 && $urandom_range(99) < event_percent) begin
          qe_valid        <= 1'b1;
          qe_queue        <= event_queue[0];
          qe_kind         <= event_kind[0];
          qe_length       <= event_length[0];
          qe_length_valid <= event_length_valid[0];
        end else begin
          qe_valid <= 1'b0;
        end
      end
    end
  end

  // Model the reader with one copy at a time in beats of 16 bytes
  always @(posedge clk) begin
    int beam;
    int bytes;
    ob_valid <= 1'b0;
    sc_valid <= 1'b0;
    if (!rst_n || dp_rst) begin
      sending = 0;
    end else begin
      if (!sending && copy_queue.size() != 0) begin
        send_queue = copy_queue.pop_front();
        send_length = copy_length.pop_front();
        send_sent = 0;
        send_abort_at = -1;
        if ($urandom_range(99) < age_drop_percent) begin
          send_abort_at = 0;
        end else if ($urandom_range(99) < abort_percent) begin
          send_abort_at = $urandom_range(send_length - 1);
        end
        sending = 1;
      end
      if (sending && $urandom_range(99) >= deq_stall_percent) begin
        beam = beam_of(send_queue);
        if (send_abort_at >= 0 && send_sent >= send_abort_at) begin
          sc_valid  <= 1'b1;
          sc_beam   <= beam;
          sc_length <= send_length;
          sc_sent   <= send_sent;
          sending = 0;
        end else begin
          bytes = (send_length - send_sent > 16) ? 16 : send_length - send_sent;
          ob_valid <= 1'b1;
          ob_beam  <= beam;
          ob_bytes <= bytes;
          send_sent += bytes;
          if (send_sent == send_length) begin
            sc_valid  <= 1'b1;
            sc_beam   <= beam;
            sc_length <= send_length;
            sc_sent   <= send_length;
            sent_bytes[send_queue] += send_length;
            sent_packets[send_queue]++;
            sending = 0;
          end
        end
      end
    end
  end

  // Host access
  logic [3:0] host_table = 4'd3;

  task automatic host(input int op, input int field, input int index, input longint data,
                      output int code, output longint result);
    @(posedge clk);
    host_req_valid <= 1'b1;
    host_req_table <= host_table;
    host_req_op    <= op;
    host_req_field <= field;
    host_req_index <= index;
    host_req_data  <= data;
    do @(posedge clk); while (!host_req_ready);
    host_req_valid <= 1'b0;
    while (!host_rsp_valid) @(posedge clk);
    code   = host_rsp_code;
    result = host_rsp_data;
  endtask

  // Check that host answers come only for requests taken, and never during reset
  int   host_outstanding;
  logic host_reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      if (host_reset_seen === 1'b1 && host_rsp_valid)
        fail("host response while the scheduler is in reset");
      host_reset_seen  <= 1'b1;
      host_outstanding <= 0;
    end else begin
      if (host_rsp_valid && host_outstanding == 0)
        fail("host response with no request outstanding");
      host_outstanding <= host_outstanding + int'(host_req_valid && host_req_ready) -
          int'(host_rsp_valid);
    end
  end

  // Write the shadow bank, then commit and wait until the banks are copied
  int copy_most = 0;

  task automatic commit_banks();
    int waited = 0;
    @(posedge clk);
    commit_pulse <= 1'b1;
    @(posedge clk);
    commit_pulse <= 1'b0;
    @(posedge clk);
    while (shadow_busy) begin
      @(posedge clk);
      waited++;
      if (waited > 20000) begin
        fail("bank copy did not finish");
        break;
      end
    end
    if (waited > copy_most) copy_most = waited;
  endtask

  task automatic set_quantum(input int queue, input int quantum);
    int code;
    longint result;
    host(1, 0, queue, quantum, code, result);
    if (code != 0) fail($sformatf("quantum write to queue %0d returned %0d", queue, code));
    commit_banks();
  endtask

  task automatic expect_host(input int op, input int field, input int index, input longint data,
                             input int code_expected, input longint result_expected);
    int code;
    longint result;
    host(op, field, index, data, code, result);
    if (code != code_expected || (code == 0 && result != result_expected)) begin
      fail($sformatf("host op %0d field %0d index %0d: code %0d data %0d, expected %0d and %0d",
                     op, field, index, code, result, code_expected, result_expected));
    end
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_decisions(input int beam, input int count);
    while (decisions[beam].size() < count) @(posedge clk);
  endtask

  // Block a queue as the queue manager's flush does, and mark it in the view
  task automatic block_queue(input int queue);
    fq_block_valid <= 1'b1;
    fq_block_queue <= queue;
    do @(posedge clk); while (!fq_block_ready);
    fq_block_valid <= 1'b0;
    view_blocked[queue] = 1'b1;
  endtask

  // Wait for the flush acknowledge, which follows the last answer of a pop in flight
  task automatic wait_flush_ack();
    longint waited = 0;
    while (!fq_ack_valid) begin
      @(posedge clk);
      waited++;
      if (waited > 10000) begin
        fail("no flush acknowledge");
        break;
      end
    end
  endtask

  task automatic wait_loaded();
    while (arrival_queue.size() != 0 || event_queue.size() != 0) @(posedge clk);
  endtask

  task automatic wait_drained(input int limit);
    int idle = 0;
    int waited = 0;
    while (idle < 40 && waited < limit) begin
      @(posedge clk);
      waited++;
      if (arrival_queue.size() == 0 && pop_wait_queue.size() == 0 && event_queue.size() == 0 &&
          copy_queue.size() == 0 && !sending && !qe_valid && !pop_valid && !ob_valid &&
          !sc_valid) begin
        idle++;
      end else begin
        idle = 0;
      end
    end
    if (waited >= limit) fail("traffic did not drain");
  endtask

  task automatic check_idle();
    int backlog = 0;
    for (int queue = 0; queue < NQ; queue++) begin
      if (!flagged[queue]) backlog += lists[queue].size();
    end
    if (backlog != 0) fail($sformatf("%0d packets never sent", backlog));
    for (int beam = 0; beam < NB; beam++) begin
      if (unfinished[beam] != 0) fail($sformatf("beam %0d model unfinished %0d", beam, unfinished[beam]));
      if (dut.u_beam.unfinished_reg[beam*14+:14] != 0) begin
        fail($sformatf("beam %0d idle with unfinished %0d", beam,
                       dut.u_beam.unfinished_reg[beam*14+:14]));
      end
    end
  endtask

  task automatic clear_records();
    for (int beam = 0; beam < NB; beam++) begin
      decisions[beam].delete();
      decision_lengths[beam].delete();
    end
    decision_time.delete();
    decision_beam.delete();
    decision_length.delete();
    for (int queue = 0; queue < NQ; queue++) begin
      sent_bytes[queue] = 0;
      sent_packets[queue] = 0;
    end
  endtask

  task automatic reset_models();
    for (int queue = 0; queue < NQ; queue++) begin
      lists[queue].delete();
      flagged[queue] = 0;
      unprocessed[queue] = 0;
      view_count[queue] = 0;
      view_pending[queue] = 0;
      view_blocked[queue] = 0;
      view_quarantined[queue] = 0;
    end
    for (int beam = 0; beam < NB; beam++) unfinished[beam] = 0;
    arrival_queue.delete();
    arrival_length.delete();
    pop_wait_queue.delete();
    pop_wait_time.delete();
    event_queue.delete();
    event_kind.delete();
    event_length.delete();
    event_length_valid.delete();
    copy_queue.delete();
    copy_length.delete();
    sending = 0;
    clear_records();
  endtask

  task automatic wait_init();
    int waited = 0;
    while (!init_done) begin
      @(posedge clk);
      waited++;
      if (waited > 2000) begin
        fail("init_done did not rise");
        break;
      end
    end
  endtask

  // Reference DRR order of preloaded queues, from the reference document's rule
  int ref_lists[NQ][$];
  int ref_quantum[NQ];
  int ref_join[NB][$];
  int expected[NB][$];

  // Preloading runs under xoff, so no DRR step happens before every queue has joined
  task automatic preload(input int queue, input int length);
    if (ref_lists[queue].size() == 0 && class_of(queue) >= 2) begin
      ref_join[beam_of(queue)].push_back(queue);
    end
    ref_lists[queue].push_back(length);
    enqueue(queue, length);
  endtask

  task automatic reference_order(input int beam);
    int active[$];
    int deficit[NQ];
    int queue;
    expected[beam].delete();
    for (int class_index = 0; class_index < 2; class_index++) begin
      queue = beam * NC + class_index;
      while (ref_lists[queue].size() != 0) begin
        expected[beam].push_back(queue);
        void'(ref_lists[queue].pop_front());
      end
    end
    active = ref_join[beam];
    foreach (deficit[index]) deficit[index] = 0;
    while (active.size() != 0) begin
      queue = active.pop_front();
      deficit[queue] += ref_quantum[queue];
      while (ref_lists[queue].size() != 0 && ref_lists[queue][0] <= deficit[queue]) begin
        deficit[queue] -= ref_lists[queue][0];
        expected[beam].push_back(queue);
        void'(ref_lists[queue].pop_front());
      end
      if (ref_lists[queue].size() == 0) begin
        deficit[queue] = 0;
      end else begin
        active.push_back(queue);
      end
    end
    ref_join[beam].delete();
  endtask

  task automatic compare_order(input int beam);
    if (decisions[beam].size() != expected[beam].size()) begin
      fail($sformatf("beam %0d: %0d decisions, reference has %0d", beam, decisions[beam].size(),
                     expected[beam].size()));
    end
    for (int index = 0; index < decisions[beam].size() && index < expected[beam].size(); index++) begin
      if (decisions[beam][index] != expected[beam][index]) begin
        fail($sformatf("beam %0d decision %0d: queue %0d, reference queue %0d", beam, index,
                       decisions[beam][index], expected[beam][index]));
        for (int around = 0; around < index + 3 && around < decisions[beam].size(); around++) begin
          $display("  %0d: queue %0d length %0d, reference queue %0d", around,
                   decisions[beam][around], decision_lengths[beam][around], expected[beam][around]);
        end
        break;
      end
    end
  endtask

  // Scenarios
  task automatic worked_example();
    int queue_a = 2;
    int queue_b = 3;
    scenario = "worked example";
    $display("[%0d] %s: quantum 500, 200 then 750 bytes", cycle, scenario);
    clear_records();
    set_quantum(queue_a, 500);
    set_quantum(queue_b, 500);
    xoff[0] <= 1'b1;
    enqueue(queue_a, 200);
    enqueue(queue_a, 750);
    enqueue(queue_b, 400);
    wait_cycles(60);

    // First turn of queue 2 only
    xoff[0] <= 1'b0;
    wait_decisions(0, 1);
    xoff[0] <= 1'b1;
    wait_cycles(60);
    if (decisions[0].size() != 1) fail("more than one decision after xoff");
    expect_host(0, 1, queue_a, 0, 0, 300);

    // Queue 3 sends. The second turn of queue 2 starts at its next pop, with 800 to
    // spend, so the host still reads 300 while the beam is held.
    xoff[0] <= 1'b0;
    wait_decisions(0, 2);
    xoff[0] <= 1'b1;
    wait_cycles(60);
    expect_host(0, 1, queue_a, 0, 0, 300);
    expect_host(0, 1, queue_b, 0, 0, 0);
    xoff[0] <= 1'b0;
    wait_drained(20000);
    expect_host(0, 1, queue_a, 0, 0, 0);
    if (decisions[0].size() != 3 || decisions[0][0] != queue_a || decisions[0][1] != queue_b ||
        decisions[0][2] != queue_a) begin
      fail("order is not 2, 3, 2");
    end
    check_idle();
    set_quantum(queue_a, 1500);
    set_quantum(queue_b, 1500);
  endtask

  // A quantum written while the current queue's turn has not popped applies to that turn
  task automatic quantum_before_turn();
    int queue_a = 7 * NC + 2;
    int queue_b = 7 * NC + 3;
    scenario = "quantum change before the turn pops";
    $display("[%0d] %s", cycle, scenario);
    clear_records();
    set_quantum(queue_a, 500);
    set_quantum(queue_b, 500);
    xoff[7] <= 1'b1;
    enqueue(queue_a, 400);
    enqueue(queue_a, 400);
    enqueue(queue_b, 100);
    wait_loaded();
    wait_cycles(60);
    expect_host(0, 1, queue_a, 0, 0, 0);
    set_quantum(queue_a, 1000);
    expect_host(0, 1, queue_a, 0, 0, 0);
    expect_host(0, 0, queue_a, 0, 0, 1000);
    xoff[7] <= 1'b0;
    wait_drained(20000);
    if (decisions[7].size() != 3 || decisions[7][0] != queue_a || decisions[7][1] != queue_a ||
        decisions[7][2] != queue_b) begin
      fail("order is not 58, 58, 59");
    end
    check_idle();
    set_quantum(queue_a, 1500);
    set_quantum(queue_b, 1500);
  endtask

  // A quantum cut below the head before the turn pops fails that turn
  task automatic quantum_cut_before_turn();
    int queue_a = 7 * NC + 2;
    int queue_b = 7 * NC + 3;
    scenario = "quantum cut before the turn pops";
    $display("[%0d] %s", cycle, scenario);
    clear_records();
    xoff[7] <= 1'b1;
    enqueue(queue_a, 1000);
    enqueue(queue_b, 100);
    wait_loaded();
    wait_cycles(60);
    set_quantum(queue_a, 500);
    xoff[7] <= 1'b0;
    wait_drained(20000);
    if (decisions[7].size() != 2 || decisions[7][0] != queue_b || decisions[7][1] != queue_a) begin
      fail("order is not 59, 58");
    end
    check_idle();
    set_quantum(queue_a, 1500);
  endtask

  task automatic preloaded_order(input string name, input int beams, input int packets,
                                 input int min_length, input int max_length, input bit strict);
    int queue;
    scenario = name;
    $display("[%0d] %s: %0d beams, %0d packets each, %0d to %0d bytes", cycle, scenario, beams,
             packets, min_length, max_length);
    clear_records();
    xoff <= '1;
    for (queue = 0; queue < NQ; queue++) begin
      ref_quantum[queue] = 1500;
    end
    for (int beam = 0; beam < beams; beam++) begin
      for (int class_index = 2; class_index < NC; class_index++) begin
        queue = beam * NC + class_index;
        ref_quantum[queue] = $urandom_range(1, 8) * 500 + $urandom_range(0, 499);
        set_quantum(queue, ref_quantum[queue]);
      end
    end
    for (int count = 0; count < packets * beams; count++) begin
      int beam = $urandom_range(beams - 1);
      int class_index = strict ? $urandom_range(NC - 1) : $urandom_range(2, NC - 1);
      preload(beam * NC + class_index, $urandom_range(min_length, max_length));
    end
    wait_loaded();
    wait_cycles(200);
    xoff <= '0;
    wait_drained(2000000);
    for (int beam = 0; beam < beams; beam++) begin
      reference_order(beam);
      compare_order(beam);
    end
    check_idle();
  endtask

  task automatic byte_shares();
    int queues[3] = '{42, 43, 44};
    int quanta[3] = '{1500, 3000, 4500};
    int counts[3] = '{500, 1000, 1500};
    longint window[3];
    longint total;
    int first_empty;
    scenario = "byte shares";
    $display("[%0d] %s: quanta 1500, 3000, 4500 with 64 to 1500 bytes", cycle, scenario);
    clear_records();
    xoff[5] <= 1'b1;
    for (int index = 0; index < 3; index++) begin
      set_quantum(queues[index], quanta[index]);
      ref_quantum[queues[index]] = quanta[index];
    end
    for (int count = 0; count < 1500; count++) begin
      for (int index = 0; index < 3; index++) begin
        if (count < counts[index]) preload(queues[index], $urandom_range(64, 1500));
      end
    end
    wait_loaded();
    wait_cycles(100);
    xoff[5] <= 1'b0;
    wait_drained(2000000);
    reference_order(5);
    compare_order(5);

    // Measure shares up to the first queue to empty
    first_empty = decisions[5].size();
    for (int index = 0; index < 3; index++) begin
      int last = -1;
      for (int position = 0; position < decisions[5].size(); position++) begin
        if (decisions[5][position] == queues[index]) last = position;
      end
      if (last < first_empty) first_empty = last;
    end
    total = 0;
    for (int index = 0; index < 3; index++) window[index] = 0;
    for (int position = 0; position < first_empty; position++) begin
      for (int index = 0; index < 3; index++) begin
        if (decisions[5][position] == queues[index]) window[index] += decision_lengths[5][position];
      end
    end
    for (int index = 0; index < 3; index++) total += window[index];
    for (int index = 0; index < 3; index++) begin
      real share = real'(window[index]) / real'(total);
      real target = real'(quanta[index]) / 9000.0;
      $display("[%0d] %s: queue %0d share %f, quantum ratio %f", cycle, scenario, queues[index],
               share, target);
      if (share < target * 0.99 || share > target * 1.01) begin
        fail($sformatf("queue %0d share %f is not within 1%% of %f", queues[index], share, target));
      end
    end
    check_idle();
    for (int index = 0; index < 3; index++) set_quantum(queues[index], 1500);
  endtask

  task automatic jumbo_behind_small_quantum();
    longint start;
    longint finish;
    int small_before = 0;
    int jumbo_at = -1;
    scenario = "9216 bytes behind quantum 500";
    $display("[%0d] %s", cycle, scenario);
    clear_records();
    xoff[1] <= 1'b1;
    set_quantum(10, 500);
    set_quantum(11, 500);
    ref_quantum[10] = 500;
    ref_quantum[11] = 500;
    preload(10, 9216);
    for (int count = 0; count < 120; count++) preload(11, 100);
    preload(10, 64);
    preload(10, 64);
    wait_loaded();
    wait_cycles(100);
    expect_host(0, 1, 10, 0, 0, 0);
    expect_host(0, 1, 11, 0, 0, 0);
    xoff[1] <= 1'b0;
    wait_drained(200000);
    reference_order(1);
    compare_order(1);
    for (int position = 0; position < decisions[1].size(); position++) begin
      if (decisions[1][position] == 10 && jumbo_at < 0) jumbo_at = position;
    end
    if (jumbo_at < 0) begin
      fail("jumbo packet never sent");
    end else begin
      start  = decision_time[0];
      finish = decision_time[jumbo_at];
      $display("[%0d] %s: sent after %0d small packets, %0d cycles, %f cycles a decision", cycle,
               scenario, jumbo_at, finish - start, real'(finish - start) / real'(jumbo_at));
      if (real'(finish - start) / real'(jumbo_at) > 9.8) begin
        fail("failed DRR steps cost the beam its decision rate");
      end
    end
    check_idle();
    set_quantum(10, 1500);
    set_quantum(11, 1500);
  endtask

  // Quanta of 100 with 64-byte packets end a turn at every pop
  task automatic turn_per_pop();
    real rate;
    scenario = "turn ends at every pop";
    $display("[%0d] %s", cycle, scenario);
    clear_records();
    xoff[3] <= 1'b1;
    pop_ready_percent = 100;
    event_percent = 100;
    for (int class_index = 2; class_index < 5; class_index++) begin
      set_quantum(3 * NC + class_index, 100);
      ref_quantum[3*NC+class_index] = 100;
    end
    for (int count = 0; count < 200; count++) begin
      for (int class_index = 2; class_index < 5; class_index++) preload(3 * NC + class_index, 64);
    end
    wait_loaded();
    wait_cycles(100);
    xoff[3] <= 1'b0;
    wait_drained(200000);
    reference_order(3);
    compare_order(3);
    rate = real'(decision_time[decision_time.size()-1] - decision_time[0]) /
        real'(decision_time.size() - 1);
    $display("[%0d] %s: %f cycles a pop", cycle, scenario, rate);
    if (rate > 9.8) fail($sformatf("%f cycles a pop with a turn change at each", rate));
    check_idle();
    for (int class_index = 2; class_index < 5; class_index++) set_quantum(3 * NC + class_index, 1500);
    pop_ready_percent = 90;
    event_percent = 90;
  endtask

  // Quanta of 1500 with 64-byte packets end a turn every 23 pops, which must cost no slot
  task automatic turn_change_rate(input int latency);
    real rate;
    scenario = $sformatf("turn changes with answers after %0d cycles", latency);
    $display("[%0d] %s", cycle, scenario);
    clear_records();
    xoff[6] <= 1'b1;
    pop_ready_percent = 100;
    event_percent = 100;
    pop_latency = latency;
    for (int count = 0; count < 150; count++) begin
      for (int class_index = 2; class_index < 5; class_index++) preload(6 * NC + class_index, 64);
    end
    wait_loaded();
    wait_cycles(100);
    xoff[6] <= 1'b0;
    wait_drained(200000);
    reference_order(6);
    compare_order(6);
    rate = real'(decision_time[decision_time.size()-1] - decision_time[0]) /
        real'(decision_time.size() - 1);
    $display("[%0d] %s: %f cycles a pop", cycle, scenario, rate);
    if (rate > 6.02) fail($sformatf("%f cycles a pop across turn changes", rate));
    check_idle();
    pop_ready_percent = 90;
    event_percent = 90;
    pop_latency = 4;
  endtask

  task automatic single_queue_rate(input int queue, input int packets, input real limit);
    longint start;
    real rate;
    scenario = $sformatf("one queue %0d at 64 bytes", queue);
    $display("[%0d] %s", cycle, scenario);
    clear_records();
    xoff[beam_of(queue)] <= 1'b1;
    pop_ready_percent = 100;
    event_percent = 100;
    pop_latency = 5;
    for (int count = 0; count < packets; count++) enqueue(queue, 64);
    wait_loaded();
    wait_cycles(100);
    xoff[beam_of(queue)] <= 1'b0;
    wait_drained(200000);
    if (decision_time.size() != packets) fail("not every packet was chosen");
    start = decision_time[0];
    rate = real'(decision_time[packets-1] - start) / real'(packets - 1);
    $display("[%0d] %s: %f cycles a pop", cycle, scenario, rate);
    if (rate > limit) fail($sformatf("%f cycles a pop, limit %f", rate, limit));
    check_idle();
    pop_ready_percent = 90;
    event_percent = 90;
    pop_latency = 4;
  endtask

  task automatic many_queue_rate(input int beams, input int packets);
    longint start;
    real rate;
    int queue;
    scenario = "64 bytes across queues";
    $display("[%0d] %s: %0d beams, %0d packets a queue", cycle, scenario, beams, packets);
    clear_records();
    xoff <= '1;
    pop_ready_percent = 100;
    event_percent = 100;
    for (int beam = 0; beam < beams; beam++) begin
      for (int class_index = 2; class_index < NC; class_index++) begin
        ref_quantum[beam*NC+class_index] = 1500;
        set_quantum(beam * NC + class_index, 1500);
      end
    end
    for (int count = 0; count < packets; count++) begin
      for (int beam = 0; beam < beams; beam++) begin
        preload(beam * NC, 64);
        preload(beam * NC + 2, 64);
        preload(beam * NC + 5, 64);
      end
    end
    wait_loaded();
    wait_cycles(100);
    xoff <= '0;
    wait_drained(400000);
    for (int beam = 0; beam < beams; beam++) begin
      reference_order(beam);
      compare_order(beam);
    end
    start = decision_time[0];
    rate = real'(decision_time[decision_time.size()-1] - start) / real'(decision_time.size() - 1);
    $display("[%0d] %s: %f cycles a pop", cycle, scenario, rate);
    if (rate > 6.02) fail($sformatf("%f cycles a pop across queues", rate));
    check_idle();
    pop_ready_percent = 90;
    event_percent = 90;
  endtask

  task automatic live_traffic(input string name, input int packets, input int beams,
                              input int xoff_percent, input int max_length);
    scenario = name;
    $display("[%0d] %s: %0d packets over %0d beams", cycle, scenario, packets, beams);
    clear_records();
    fork
      begin
        for (int count = 0; count < packets; count++) begin
          int queue = $urandom_range(beams * NC - 1);
          enqueue(queue, $urandom_range(1, max_length));
          if ($urandom_range(3) == 0) wait_cycles($urandom_range(1, 8));
        end
      end
      begin
        for (int step = 0; step < packets / 4; step++) begin
          for (int beam = 0; beam < beams; beam++) begin
            xoff[beam] <= ($urandom_range(99) < xoff_percent);
          end
          wait_cycles($urandom_range(1, 40));
        end
        xoff <= '0;
      end
    join
    wait_drained(2000000);
    check_idle();
  endtask

  task automatic flush_middle();
    int queues[4] = '{18, 19, 20, 21};
    int code;
    longint result;
    scenario = "flush in the middle of the ActiveList";
    $display("[%0d] %s", cycle, scenario);
    clear_records();
    deq_stall_percent = 50;
    for (int count = 0; count < 40; count++) begin
      foreach (queues[index]) enqueue(queues[index], $urandom_range(64, 1500));
    end
    wait_decisions(2, 13);

    // Block queue 19 while pops of it are in flight
    @(posedge clk);
    block_queue(19);
    wait_flush_ack();
    if (fq_ack_queue != 19) fail("acknowledge names another queue");
    if (unprocessed[19] != 0 || view_pending[19] != 0) fail("acknowledge with a pop in flight");

    // Remove every entry and drop arrivals, as the queue manager does
    flagged[19] = 1'b1;
    lists[19].delete();
    for (int count = 0; count < 10; count++) enqueue(19, 100);
    wait_cycles(300);
    wait_loaded();
    @(posedge clk);
    fq_resume_valid <= 1'b1;
    fq_resume_queue <= 19;
    do @(posedge clk); while (!fq_resume_ready);
    fq_resume_valid <= 1'b0;
    flagged[19] = 1'b0;
    view_blocked[19] = 1'b0;
    view_count[19] = 0;

    // Send arrivals to every queue of the list, which must all be served
    for (int count = 0; count < 30; count++) begin
      foreach (queues[index]) enqueue(queues[index], $urandom_range(64, 1500));
    end
    wait_drained(400000);
    deq_stall_percent = 0;
    check_idle();
    if (sent_packets[19] == 0) fail("queue 19 never served after resume");
  endtask

  task automatic host_checks();
    scenario = "host table";
    $display("[%0d] %s", cycle, scenario);
    expect_host(0, 0, 7, 0, 0, 1500);
    expect_host(1, 0, 7, 777, 0, 0);
    expect_host(0, 0, 7, 0, 0, 777);
    expect_host(1, 1, 7, 5, 5, 0);
    expect_host(0, 9, 7, 0, 5, 0);
    expect_host(2, 0, 7, 0, 4, 0);
    expect_host(0, 0, 256, 0, 3, 0);
    expect_host(0, 1, 7, 0, 0, 0);
    set_quantum(7, 1500);
  endtask

  // Beam weights go to the shadow bank and apply after a commit
  task automatic set_weight(input int beam, input int weight);
    int code;
    longint result;
    host_table = 4'd5;
    host(1, 0, beam, weight, code, result);
    host_table = 4'd3;
    if (code != 0) fail($sformatf("weight write to beam %0d returned %0d", beam, code));
    commit_banks();
  endtask

  task automatic beam_host_checks();
    int code;
    longint result;
    scenario = "beam table";
    $display("[%0d] %s", cycle, scenario);
    host_table = 4'd5;
    expect_host(0, 0, 3, 0, 0, 1500);
    expect_host(1, 0, 3, 2222, 0, 0);
    expect_host(0, 0, 3, 0, 0, 2222);
    expect_host(0, 1, 3, 0, 0, 0);
    expect_host(1, 1, 3, 5, 5, 0);
    expect_host(0, 0, NB, 0, 3, 0);
    expect_host(2, 0, 3, 0, 4, 0);

    // A write while the banks are copied returns BUSY and changes nothing
    @(posedge clk);
    commit_pulse <= 1'b1;
    @(posedge clk);
    commit_pulse <= 1'b0;
    expect_host(1, 0, 3, 3333, 1, 0);
    host_table = 4'd3;
    expect_host(1, 0, 9, 777, 1, 0);
    while (shadow_busy) @(posedge clk);
    host_table = 4'd5;
    expect_host(0, 0, 3, 0, 0, 2222);
    if (dut.u_beam.weight_reg[3*16+:16] != 2222) fail("beam 3 weight not active after commit");
    host_table = 4'd3;
    expect_host(0, 0, 9, 0, 0, 1500);
    set_weight(3, 1500);
  endtask

  // Beams in the CIR tier go before the PIR tier
  task automatic beam_tiers();
    int last_cir;
    int others;
    scenario = "CIR tier before PIR tier";
    $display("[%0d] %s", cycle, scenario);
    clear_records();
    pop_ready_percent = 100;
    event_percent = 100;
    pop_latency = 5;
    xoff[9] <= 1'b1;
    xoff[10] <= 1'b1;
    xoff[11] <= 1'b1;
    sh_cir_ok <= '0;
    sh_cir_ok[10] <= 1'b1;
    for (int count = 0; count < 100; count++) begin
      for (int beam = 9; beam < 12; beam++) enqueue(beam * NC + 2, 64);
    end
    wait_loaded();
    wait_cycles(100);
    xoff[9] <= 1'b0;
    xoff[10] <= 1'b0;
    xoff[11] <= 1'b0;
    wait_drained(200000);
    last_cir = -1;
    others = 0;
    foreach (decision_beam[index]) if (decision_beam[index] == 10) last_cir = index;
    for (int index = 0; index < last_cir; index++) if (decision_beam[index] != 10) others++;
    $display("[%0d] %s: %0d PIR decisions before the last CIR one at %0d", cycle, scenario,
             others, last_cir);
    // The PIR beams take only the slots in which the CIR beam is loading its queue or
    // waiting for an answer
    if (others > 5) fail($sformatf("%0d PIR decisions before the CIR beam drained", others));
    check_idle();
    sh_cir_ok <= '1;
    pop_ready_percent = 90;
    event_percent = 90;
    pop_latency = 4;
  endtask

  // Weighted DRR shares and order among beams, and 6 cycles a decision across turn
  // changes. With answers later than a decision needs them, the order stays the same.
  task automatic beam_shares(int latency, int packets);
    int beams[3] = '{12, 13, 14};
    int weights[3] = '{1500, 3000, 4500};
    longint window[3];
    longint total;
    int first_empty;
    real rate;
    scenario = "beam weighted DRR";
    $display("[%0d] %s: weights 1500, 3000, 4500 at 64 bytes, answers after %0d cycles",
             cycle, scenario, latency);
    clear_records();
    pop_ready_percent = 100;
    event_percent = 100;
    pop_latency = latency;
    sh_cir_ok <= '0;
    for (int index = 0; index < 3; index++) begin
      xoff[beams[index]] <= 1'b1;
      set_weight(beams[index], weights[index]);
    end
    for (int count = 0; count < 3 * packets; count++) begin
      for (int index = 0; index < 3; index++) begin
        if (count < packets * (index + 1)) enqueue(beams[index] * NC + 3, 64);
      end
    end
    wait_loaded();
    wait_cycles(100);
    for (int index = 0; index < 3; index++) xoff[beams[index]] <= 1'b0;
    wait_drained(800000);

    // Measure shares up to the first beam to empty, and the decision rate over them
    first_empty = decision_beam.size();
    for (int index = 0; index < 3; index++) begin
      int last = -1;
      foreach (decision_beam[position]) if (decision_beam[position] == beams[index]) last = position;
      if (last < first_empty) first_empty = last;
    end
    total = 0;
    for (int index = 0; index < 3; index++) window[index] = 0;
    for (int position = 0; position < first_empty; position++) begin
      for (int index = 0; index < 3; index++) begin
        if (decision_beam[position] == beams[index]) window[index] += decision_length[position];
      end
    end
    for (int index = 0; index < 3; index++) total += window[index];
    for (int index = 0; index < 3; index++) begin
      real share = real'(window[index]) / real'(total);
      real target = real'(weights[index]) / 9000.0;
      $display("[%0d] %s: beam %0d share %f, weight ratio %f", cycle, scenario, beams[index],
               share, target);
      if (latency <= 5 && (share < target * 0.99 || share > target * 1.01)) begin
        fail($sformatf("beam %0d share %f is not within 1%% of %f", beams[index], share, target));
      end
    end
    rate = real'(decision_time[first_empty-1] - decision_time[0]) / real'(first_empty - 1);
    $display("[%0d] %s: %f cycles a decision", cycle, scenario, rate);
    if (latency <= 5 && rate > 6.02) begin
      fail($sformatf("%f cycles a decision across beam turns", rate));
    end

    // Replay the rule of the specification: a look from the current beam up, a weight at
    // the start of each turn, and a second look for a started turn of the current beam
    begin
      int deficit[3] = '{0, 0, 0};
      bit turn[3] = '{0, 0, 0};
      int current = decision_beam[0];
      int wrong = -1;
      for (int position = 0; position < first_empty && wrong < 0; position++) begin
        int start = current;
        int expected = -1;
        bit again = 1'b0;
        for (int step = 0; step < 32 && expected < 0; step++) begin
          for (int index = 0; index < 3; index++) begin
            if (beams[index] == (start + step) % 32 && expected < 0) begin
              bit started = turn[index];
              if (!turn[index]) begin
                deficit[index] += weights[index];
                turn[index] = 1'b1;
              end
              if (64 <= deficit[index]) begin
                deficit[index] -= 64;
                expected = beams[index];
              end else begin
                turn[index] = 1'b0;
                if (step == 0 && started) again = 1'b1;
              end
            end
          end
        end
        for (int index = 0; index < 3; index++) begin
          if (expected < 0 && again && beams[index] == start) begin
            deficit[index] += weights[index];
            turn[index] = 1'b1;
            if (64 <= deficit[index]) begin
              deficit[index] -= 64;
              expected = beams[index];
            end else begin
              turn[index] = 1'b0;
            end
          end
        end
        if (expected >= 0) current = expected;
        if (expected != decision_beam[position]) wrong = position;
      end
      if (wrong >= 0) begin
        fail($sformatf("decision %0d went to beam %0d, where the rule chooses another",
                       wrong, decision_beam[wrong]));
      end else begin
        $display("[%0d] %s: %0d decisions in the order of the rule", cycle, scenario,
                 first_empty);
      end
    end
    check_idle();
    for (int index = 0; index < 3; index++) set_weight(beams[index], 1500);
    sh_cir_ok <= '1;
    pop_ready_percent = 90;
    event_percent = 90;
    pop_latency = 4;
  endtask

  // A flush of a beam's only backlogged queue while its last pop is unanswered leaves
  // the beam backlogged, so its deficit and turn flag stay until the answer shows the
  // queue empty
  task automatic flush_with_pop_in_flight();
    int beam = 24;
    int queue = 24 * NC + 3;
    int expected = 1500 - 200;
    int held = 0;
    scenario = "flush with a pop in flight";
    $display("[%0d] %s", cycle, scenario);
    clear_records();
    sh_cir_ok <= '0;
    pop_latency = 60;
    enqueue(queue, 200);
    wait_decisions(beam, 1);
    wait_cycles(4);

    // Block the queue and check the beam until the answer
    block_queue(queue);
    while (pop_wait_queue.size() != 0) begin
      @(posedge clk);
      if (dut.u_beam.beam_turn_reg[beam] !== 1'b1 ||
          dut.u_beam.beam_deficit_reg[beam*17+:17] != expected) begin
        fail($sformatf("beam %0d deficit %0d turn %0d with its pop unanswered, expected %0d",
                       beam, dut.u_beam.beam_deficit_reg[beam*17+:17],
                       dut.u_beam.beam_turn_reg[beam], expected));
        break;
      end
      held++;
    end
    wait_flush_ack();
    wait_cycles(4);
    if (dut.u_beam.beam_turn_reg[beam] !== 1'b0 || dut.u_beam.beam_deficit_reg[beam*17+:17] != 0) begin
      fail("beam kept its deficit after the answer emptied its queue");
    end
    $display("[%0d] %s: deficit %0d and turn checked for %0d cycles before the answer",
             cycle, scenario, expected, held);

    // Resume the queue
    @(posedge clk);
    fq_resume_valid <= 1'b1;
    fq_resume_queue <= queue;
    do @(posedge clk); while (!fq_resume_ready);
    fq_resume_valid <= 1'b0;
    view_blocked[queue] = 1'b0;
    view_count[queue] = 0;
    wait_drained(100000);
    check_idle();
    pop_latency = 4;
    sh_cir_ok <= '1;
  endtask

  // A weight cut whose bank copy lands on a grant of a beam with no started turn must not
  // let the capture spend more than the new weight. Beam 20 waits with a deficit of 0,
  // a 1,000-byte head and a weight of 1,000 outside the PIR tier, and joins it 0 to 5
  // cycles after the copy reads its weight word, which is written 2 cycles later with
  // the cut to 500. The copy's reads of the beam's words hold its grant until they are
  // done, and the capture tests the head against the new sum in any case.
  bit deficit_watch = 1'b0;
  int deficit_most = 0;

  always @(posedge clk) begin
    if (deficit_watch && rst_n && !dp_rst) begin
      int deficit;
      deficit = dut.u_beam.beam_deficit_reg[20*17+:17];
      if (deficit > deficit_most) deficit_most = deficit;
      if (deficit >= 1000 + 9216) fail($sformatf("beam 20 deficit %0d", deficit));
    end
  end

  task automatic weight_cut_at_grant();
    int beam = 20;
    int queue = 20 * NC + 3;
    int code;
    int hits = 0;
    longint result;
    scenario = "weight cut at a grant";
    $display("[%0d] %s: beam 20 at 1,000 bytes, weight 1,000 cut to 500", cycle, scenario);
    clear_records();
    sh_cir_ok <= '0;
    set_weight(beam, 1000);
    deficit_watch = 1'b1;
    deficit_most = 0;
    for (int delay = 0; delay < 6; delay++) begin
      longint grant_cycle = -100;
      longint write_cycle = -100;
      sh_pir_ok[beam] <= 1'b0;
      for (int count = 0; count < 4; count++) enqueue(queue, 1000);
      wait_loaded();
      wait_cycles(20);

      // Write the cut and commit, and let the beam into the PIR tier after the delay
      host_table = 4'd5;
      host(1, 0, beam, 500, code, result);
      host_table = 4'd3;
      if (code != 0) fail($sformatf("weight write to beam %0d returned %0d", beam, code));
      fork
        commit_banks();
        begin
          int waited = 0;
          while (!(dut.access_sweep && dut.sweep_queue[QUEUE_W-1:QUEUE_W-BEAM_W] == beam) &&
                 waited < 20000) begin
            @(posedge clk);
            waited++;
          end
          for (int step = 0; step < 32; step++) begin
            if (step == delay) sh_pir_ok[beam] <= 1'b1;
            @(posedge clk);
            if (dut.u_beam.weight_we && dut.u_beam.weight_beam == beam) write_cycle = cycle;
            if (dut.u_beam.grant_take && dut.u_beam.beam_grant_index == beam &&
                grant_cycle < 0) begin
              grant_cycle = cycle;
            end
          end
        end
      join
      $display("[%0d] %s: delay %0d, first grant %0d cycles after the weight write", cycle,
               scenario, delay, grant_cycle - write_cycle);
      if (grant_cycle < 0 || write_cycle < 0) fail("no grant or no weight write seen");
      if (grant_cycle == write_cycle || grant_cycle == write_cycle + 1) hits++;
      wait_drained(200000);
      set_weight(beam, 1000);
    end
    deficit_watch = 1'b0;
    check_idle();
    $display("[%0d] %s: %0d grants in the cycle of the weight write or the next, deficit at most %0d",
             cycle, scenario, hits, deficit_most);
    set_weight(beam, 1500);
    sh_cir_ok <= '1;
  endtask

  // A strict class without rate tokens is passed over and takes the beam back when they
  // return, and no decision is made without link tokens
  task automatic rate_gating();
    int beam = 21;
    int first_zero;
    scenario = "rate tokens";
    $display("[%0d] %s", cycle, scenario);
    clear_records();
    xoff[beam] <= 1'b1;
    sh_queue_ok[beam*NC] <= 1'b0;
    for (int count = 0; count < 30; count++) begin
      enqueue(beam * NC, 64);
      enqueue(beam * NC + 1, 64);
      enqueue(beam * NC + 2, 64);
    end
    wait_loaded();
    wait_cycles(100);
    sh_link_ok <= 1'b0;
    xoff[beam] <= 1'b0;
    wait_cycles(300);
    if (decision_time.size() != 0) fail("a decision was made without link tokens");
    sh_link_ok <= 1'b1;
    wait_decisions(beam, 20);
    foreach (decisions[beam][index]) begin
      if (decisions[beam][index] == beam * NC) fail("class 0 chosen without rate tokens");
    end
    sh_queue_ok[beam*NC] <= 1'b1;
    wait_drained(200000);
    first_zero = -1;
    foreach (decisions[beam][index]) begin
      if (decisions[beam][index] == beam * NC && first_zero < 0) first_zero = index;
    end
    $display("[%0d] %s: class 0 first chosen at decision %0d", cycle, scenario, first_zero);
    if (first_zero < 20 || first_zero > 24) fail("class 0 did not take the beam back at once");
    check_idle();
  endtask

  // A quarantined queue is never chosen again, even after RESUME, until the datapath reset
  task automatic quarantine_queue();
    int beam = 22;
    int queue = 22 * NC + 3;
    scenario = "quarantine";
    $display("[%0d] %s", cycle, scenario);
    clear_records();
    xoff[beam] <= 1'b1;
    for (int count = 0; count < 40; count++) begin
      enqueue(beam * NC + 2, $urandom_range(64, 1500));
      enqueue(queue, $urandom_range(64, 1500));
      enqueue(beam * NC + 4, $urandom_range(64, 1500));
    end
    wait_loaded();
    wait_cycles(50);
    @(posedge clk);
    qq_valid <= 1'b1;
    qq_queue <= queue;
    @(posedge clk);
    qq_valid <= 1'b0;
    view_quarantined[queue] = 1'b1;
    flagged[queue] = 1'b1;
    xoff[beam] <= 1'b0;
    wait_drained(200000);
    @(posedge clk);
    fq_resume_valid <= 1'b1;
    fq_resume_queue <= queue;
    do @(posedge clk); while (!fq_resume_ready);
    fq_resume_valid <= 1'b0;
    view_count[queue] = 0;
    lists[queue].delete();
    flagged[queue] = 1'b0;
    for (int count = 0; count < 10; count++) enqueue(queue, 100);
    enqueue(beam * NC + 2, 100);
    wait_drained(20000);
    foreach (decisions[beam][index]) begin
      if (decisions[beam][index] == queue) fail("quarantined queue chosen");
    end
    if (decisions[beam].size() != 81) fail($sformatf("%0d decisions, expected 81", decisions[beam].size()));
    @(posedge clk);
    dp_rst <= 1'b1;
    @(posedge clk);
    dp_rst <= 1'b0;
    reset_models();
    wait_init();
  endtask

  task automatic reset_in_traffic(input bit full);
    scenario = full ? "reset in traffic" : "datapath reset in traffic";
    $display("[%0d] %s", cycle, scenario);
    set_quantum(100, 999);
    clear_records();
    fork
      begin
        for (int count = 0; count < 1000; count++) begin
          enqueue($urandom_range(8 * NC - 1), $urandom_range(1, 3000));
          if ($urandom_range(3) == 0) wait_cycles($urandom_range(1, 8));
        end
      end
    join_none
    wait_cycles(700);
    disable fork;
    @(posedge clk);
    if (full) rst_n <= 1'b0;
    else dp_rst <= 1'b1;
    @(posedge clk);
    dp_rst <= 1'b0;
    if (full) wait_cycles(2);
    rst_n  <= 1'b1;
    dp_rst <= 1'b0;
    reset_models();
    xoff <= '0;
    @(posedge clk);
    if (init_done) fail("init_done high right after reset");
    wait_init();
    expect_host(0, 0, 100, 0, 0, full ? 1500 : 999);
    // The first commit after a reset copies every word, so a later commit keeps its value
    if (full) begin
      set_quantum(50, 700);
      set_quantum(51, 800);
      expect_host(0, 0, 50, 0, 0, 700);
      set_quantum(50, 1500);
      set_quantum(51, 1500);
    end
    live_traffic(full ? "traffic after reset" : "traffic after datapath reset", 400, 8, 10, 3000);
    set_quantum(100, 1500);
  endtask

  // A beam whose strict class waits for the older of two answers keeps its turn, so the
  // copies of each beam leave in one run. The weight of 1500 covers each backlog.
  task automatic strict_answer_wait();
    int first;
    int runs;
    scenario = "strict class waits for its older answer";
    $display("[%0d] %s", cycle, scenario);
    clear_records();
    pop_ready_percent = 100;
    event_percent = 100;
    pop_latency = 12;
    sh_cir_ok <= '0;
    xoff[20] <= 1'b1;
    xoff[21] <= 1'b1;
    for (int count = 0; count < 2; count++) enqueue(20 * NC, 100);
    for (int count = 0; count < 3; count++) enqueue(20 * NC + 1, 100);
    for (int count = 0; count < 3; count++) enqueue(21 * NC, 100);
    wait_loaded();
    wait_cycles(100);
    first = dut.u_beam.pir_beam_reg == 21 ? 21 : 20;
    xoff[20] <= 1'b0;
    xoff[21] <= 1'b0;
    wait_drained(20000);
    runs = 0;
    foreach (decision_beam[index]) begin
      if (index == 0 || decision_beam[index] != decision_beam[index-1]) runs++;
    end
    $display("[%0d] %s: %0d decisions in %0d runs", cycle, scenario, decision_beam.size(),
             runs);
    if (decision_beam.size() != 8 || runs != 2 || decision_beam[0] != first) begin
      fail($sformatf("%0d decisions in %0d runs from beam %0d, expected 8 in 2 from beam %0d",
                     decision_beam.size(), runs,
                     decision_beam.size() ? decision_beam[0] : -1, first));
    end
    check_idle();
    sh_cir_ok <= '1;
    pop_ready_percent = 90;
    event_percent = 90;
    pop_latency = 4;
  endtask

  // A beam whose last pop waits for its answer, with nothing else queued, does not hold
  // the PIR tier
  task automatic last_answer_no_wait(input int lone, input int class_index);
    longint gap;
    int other = lone + 1;
    scenario = $sformatf("last answer of class %0d", class_index);
    $display("[%0d] %s", cycle, scenario);
    clear_records();
    pop_ready_percent = 100;
    event_percent = 100;
    pop_latency = 40;
    sh_cir_ok <= '0;
    xoff[lone] <= 1'b1;
    xoff[other] <= 1'b1;
    enqueue(lone * NC + class_index, 64);
    for (int count = 0; count < 20; count++) enqueue(other * NC + class_index, 64);
    wait_loaded();
    wait_cycles(100);
    if (dut.u_beam.pir_beam_reg == other) fail("the lone beam does not come first");
    xoff[lone] <= 1'b0;
    xoff[other] <= 1'b0;
    wait_drained(20000);
    if (decision_beam.size() != 21) begin
      fail($sformatf("%0d decisions, expected 21", decision_beam.size()));
    end else begin
      gap = -1;
      foreach (decision_beam[index]) begin
        if (index != 0 && decision_beam[index-1] == lone) begin
          gap = decision_time[index] - decision_time[index-1];
        end
      end
      $display("[%0d] %s: next decision %0d cycles after beam %0d's", cycle, scenario, gap, lone);
      if (gap < 0 || gap > 6) fail($sformatf("next decision %0d cycles after beam %0d's", gap, lone));
    end
    check_idle();
    sh_cir_ok <= '1;
    pop_ready_percent = 90;
    event_percent = 90;
    pop_latency = 4;
  endtask

  // A strict class whose last known packet has been popped is empty, so its beam moves
  // to the next class at the commit and the PIR decisions keep their 6-cycle pace. Beam
  // A holds one class 0, one class 1 and four class 2 packets, beam B twenty class 2
  // packets, all of 64 bytes, and both weights of 1,500 cover every backlog.
  task automatic strict_last_pop_pace();
    int lone = 26;
    int other = 27;
    int first;
    int runs = 0;
    longint gap;
    longint widest = 0;
    scenario = "strict class after its last known packet";
    $display("[%0d] %s", cycle, scenario);
    clear_records();
    pop_ready_percent = 100;
    event_percent = 100;
    pop_latency = 4;
    sh_cir_ok <= '0;
    xoff[lone] <= 1'b1;
    xoff[other] <= 1'b1;
    enqueue(lone * NC, 64);
    enqueue(lone * NC + 1, 64);
    for (int count = 0; count < 4; count++) enqueue(lone * NC + 2, 64);
    for (int count = 0; count < 20; count++) enqueue(other * NC + 2, 64);
    wait_loaded();
    wait_cycles(100);
    first = dut.u_beam.pir_beam_reg == other ? other : lone;
    xoff[lone] <= 1'b0;
    xoff[other] <= 1'b0;
    wait_drained(20000);
    foreach (decision_time[index]) begin
      if (index == 0 || decision_beam[index] != decision_beam[index-1]) runs++;
      if (index != 0) begin
        gap = decision_time[index] - decision_time[index-1];
        if (gap > widest) widest = gap;
      end
    end
    $display("[%0d] %s: %0d decisions in %0d runs, widest gap %0d cycles", cycle, scenario,
             decision_beam.size(), runs, widest);
    if (decision_beam.size() != 26 || runs != 2 || decision_beam[0] != first) begin
      fail($sformatf("%0d decisions in %0d runs from beam %0d, expected 26 in 2 from beam %0d",
                     decision_beam.size(), runs,
                     decision_beam.size() ? decision_beam[0] : -1, first));
    end
    if (widest > 6) fail($sformatf("decisions %0d cycles apart, expected 6", widest));
    check_idle();
    sh_cir_ok <= '1;
    pop_ready_percent = 90;
    event_percent = 90;
  endtask

  // Hold the link from 6,000 bytes chosen and not yet sent until they fall below 1,500,
  // so that decisions come in bursts and no beam meets the 9,216-byte rule, which leaves
  // the PIR order to the rule of turns alone
  bit link_throttle = 1'b0;

  always @(posedge clk) begin
    int total;
    if (link_throttle) begin
      total = 0;
      for (int beam = 0; beam < NB; beam++) total += unfinished[beam];
      sh_link_ok <= total < (sh_link_ok ? 6000 : 1500);
    end
  end

  // Write quanta and weights into the shadow bank and make them active with one commit
  task automatic set_banks(input int beams[], input int weights[], input int quanta[][NC]);
    int code;
    longint result;
    foreach (beams[index]) begin
      host_table = 4'd5;
      host(1, 0, beams[index], weights[index], code, result);
      host_table = 4'd3;
      if (code != 0) fail($sformatf("weight write to beam %0d returned %0d", beams[index], code));
      for (int class_index = 2; class_index < NC; class_index++) begin
        host(1, 0, beams[index] * NC + class_index, quanta[index][class_index], code, result);
        if (code != 0) fail($sformatf("quantum write to beam %0d returned %0d", beams[index], code));
      end
    end
    commit_banks();
  endtask

  // Replay the PIR rule over beams that were loaded behind xoff and released together.
  // Each beam's candidate is the next copy that it sent, because nothing arrives later.
  // A beam given as late is not looked at in the first decision, which was granted before
  // the load of its arrival applied.
  task automatic replay_beam_order(input int beams[], input int weights[], input int start,
                                   input int late = -1);
    int deficit[NB];
    bit turn[NB];
    int next[NB];
    int weight_of[NB];
    int current = start;
    for (int beam = 0; beam < NB; beam++) begin
      deficit[beam] = 0;
      turn[beam] = 1'b0;
      next[beam] = 0;
      weight_of[beam] = -1;
    end
    foreach (beams[index]) weight_of[beams[index]] = weights[index];
    foreach (decision_beam[position]) begin
      int expected = -1;
      int looks = 0;
      while (expected < 0 && looks < 4) begin
        bit again = 1'b0;
        looks++;
        for (int step = 0; step < NB && expected < 0; step++) begin
          int beam = (current + step) % NB;
          if (weight_of[beam] >= 0 && next[beam] < decision_lengths[beam].size() &&
              !(position == 0 && beam == late)) begin
            int length = decision_lengths[beam][next[beam]];
            bit started = turn[beam];
            if (!turn[beam]) begin
              deficit[beam] += weight_of[beam];
              turn[beam] = 1'b1;
            end
            if (length <= deficit[beam]) begin
              expected = beam;
            end else begin
              turn[beam] = 1'b0;
              if (step == 0 && started) again = 1'b1;
            end
          end
        end
        if (expected < 0 && again) begin
          deficit[current] += weight_of[current];
          turn[current] = 1'b1;
          if (decision_lengths[current][next[current]] <= deficit[current]) begin
            expected = current;
          end else begin
            turn[current] = 1'b0;
          end
        end
      end
      if (expected != decision_beam[position]) begin
        fail($sformatf("decision %0d went to beam %0d, where the rule chooses beam %0d",
                       position, decision_beam[position], expected));
        return;
      end
      deficit[expected] -= decision_length[position];
      next[expected]++;
      current = expected;
    end
    $display("[%0d] %s: %0d decisions in the order of the rule", cycle, scenario,
             decision_beam.size());
  endtask

  // A parked beam whose xoff falls in the same cycle as another beam's waits for its
  // evaluation before the look goes past it. The look reaches the parked DRR beam first,
  // and its walk (class 3 fails, class 7 fails, class 2 fits) gives the 786-byte copy.
  task automatic parked_release();
    int start = dut.u_beam.pir_beam_reg;
    int parked = (start + 2) % NB;
    int strict = (start + 7) % NB;
    int beams[] = '{parked, strict};
    int weights[] = '{3290, 2506};
    int quanta[][NC] = '{'{0, 0, 1650, 679, 1402, 362, 302, 237},
                         '{0, 0, 1724, 211, 822, 1115, 915, 1526}};
    int parked_heads[5] = '{874, 1020, 786, 655, 681};
    int parked_classes[5] = '{3, 7, 2, 6, 4};
    scenario = "parked beam after xoff falls";
    $display("[%0d] %s: beams %0d and %0d from beam %0d", cycle, scenario, parked, strict, start);
    set_banks(beams, weights, quanta);
    clear_records();
    pop_ready_percent = 100;
    event_percent = 100;
    pop_latency = 5;
    sh_cir_ok <= '0;
    link_throttle = 1'b1;
    xoff[parked] <= 1'b1;
    xoff[strict] <= 1'b1;
    for (int index = 0; index < 5; index++) begin
      enqueue(parked * NC + parked_classes[index], parked_heads[index]);
    end
    for (int index = 0; index < 7; index++) begin
      enqueue(parked * NC + 2 + $urandom_range(5), $urandom_range(600, 1200));
    end
    enqueue(strict * NC, 1064);
    for (int index = 0; index < 11; index++) begin
      enqueue(strict * NC + $urandom_range(7), $urandom_range(600, 1200));
    end
    wait_loaded();
    wait_cycles(100);
    if (!dut.parked_reg[parked]) fail($sformatf("beam %0d is not parked under xoff", parked));
    xoff[parked] <= 1'b0;
    xoff[strict] <= 1'b0;
    wait_drained(100000);
    if (decision_beam.size() != 24) begin
      fail($sformatf("%0d decisions, expected 24", decision_beam.size()));
    end else if (decision_beam[0] != parked || decision_length[0] != 786) begin
      fail($sformatf("first decision beam %0d with %0d bytes, expected beam %0d with 786",
                     decision_beam[0], decision_length[0], parked));
    end else begin
      replay_beam_order(beams, weights, start);
    end
    check_idle();
    link_throttle = 1'b0;
    sh_link_ok <= 1'b1;
    sh_cir_ok <= '1;
    for (int index = 0; index < 2; index++) set_weight(beams[index], 1500);
    pop_ready_percent = 90;
    event_percent = 90;
    pop_latency = 4;
  endtask

  // Six beams of DRR classes with quanta far below some heads, loaded behind xoff. The
  // walks over their DRR lists read interim queues whose heads need not fit the beam
  // deficit, and the look must wait for the walk rather than pass the beam over.
  task automatic drr_walk_order(input int packets);
    int start = dut.u_beam.pir_beam_reg;
    int beams[] = new[6];
    int weights[] = '{627, 1557, 2204, 3290, 4410, 5635};
    int quanta[][NC] = new[6];
    logic [NB-1:0] held = '0;
    scenario = "beam order over DRR walks";
    foreach (beams[index]) begin
      beams[index] = (start + 1 + 3 * index) % NB;
      for (int class_index = 0; class_index < NC; class_index++) begin
        quanta[index][class_index] = $urandom_range(300, 3000);
      end
    end
    $display("[%0d] %s: %0d packets to beams %0d to %0d", cycle, scenario, packets,
             beams[0], beams[5]);
    set_banks(beams, weights, quanta);
    clear_records();
    pop_ready_percent = 100;
    event_percent = 100;
    pop_latency = 5;
    sh_cir_ok <= '0;
    link_throttle = 1'b1;
    // Raise the xoff bits with one write, because nonblocking writes to single bits in
    // a loop are not all kept by every simulator
    foreach (beams[index]) held[beams[index]] = 1'b1;
    xoff <= xoff | held;
    for (int count = 0; count < packets; count++) begin
      int beam = beams[$urandom_range(5)];
      int class_index = $urandom_range(9) == 0 ? 1 : $urandom_range(2, NC - 1);
      enqueue(beam * NC + class_index, $urandom_range(1, 1500));
    end
    wait_loaded();
    wait_cycles(100);
    xoff <= xoff & ~held;
    wait_drained(400000);
    if (decision_beam.size() != packets) begin
      fail($sformatf("%0d decisions, expected %0d", decision_beam.size(), packets));
    end else begin
      replay_beam_order(beams, weights, start);
    end
    check_idle();
    link_throttle = 1'b0;
    sh_link_ok <= 1'b1;
    sh_cir_ok <= '1;
    foreach (beams[index]) set_weight(beams[index], 1500);
    pop_ready_percent = 90;
    event_percent = 90;
    pop_latency = 4;
  endtask

  // A beam whose class 0 queue loses its rate tokens moves to its DRR queue, and the
  // look waits for the move rather than passing the beam over
  task automatic strict_bucket_move();
    int start = dut.u_beam.pir_beam_reg;
    int moved = (start + 2) % NB;
    int other = (start + 5) % NB;
    scenario = "strict class losing its tokens";
    $display("[%0d] %s: beams %0d and %0d from beam %0d", cycle, scenario, moved, other, start);
    clear_records();
    pop_ready_percent = 100;
    event_percent = 100;
    pop_latency = 5;
    sh_cir_ok <= '0;
    sh_link_ok <= 1'b0;
    for (int count = 0; count < 3; count++) enqueue(moved * NC, 200);
    for (int count = 0; count < 5; count++) enqueue(moved * NC + 2, 300);
    for (int count = 0; count < 5; count++) enqueue(other * NC + 2, 300);
    wait_loaded();
    wait_cycles(100);
    @(posedge clk);
    sh_queue_ok[moved * NC] <= 1'b0;
    sh_link_ok <= 1'b1;
    wait_cycles(200);
    sh_queue_ok[moved * NC] <= 1'b1;
    wait_drained(20000);
    if (decision_beam.size() != 13) begin
      fail($sformatf("%0d decisions, expected 13", decision_beam.size()));
    end else if (decisions[moved].size() == 0 || decision_beam[0] != moved ||
                 decisions[moved][0] != moved * NC + 2) begin
      fail($sformatf("first decision beam %0d, expected queue %0d", decision_beam[0],
                     moved * NC + 2));
    end else begin
      $display("[%0d] %s: first decision from queue %0d", cycle, scenario, moved * NC + 2);
    end
    check_idle();
    sh_cir_ok <= '1;
    pop_ready_percent = 90;
    event_percent = 90;
    pop_latency = 4;
  endtask

  // A host read of a beam's queue word makes the beam busy for two cycles, and the look
  // waits for it rather than passing it over
  task automatic read_in_flight();
    int start = dut.u_beam.pir_beam_reg;
    int read = (start + 2) % NB;
    int other = (start + 5) % NB;
    scenario = "read in flight for a beam";
    $display("[%0d] %s: beams %0d and %0d from beam %0d", cycle, scenario, read, other, start);
    clear_records();
    pop_ready_percent = 100;
    event_percent = 100;
    pop_latency = 5;
    sh_cir_ok <= '0;
    sh_link_ok <= 1'b0;
    for (int count = 0; count < 5; count++) enqueue(read * NC + 2, 300);
    for (int count = 0; count < 5; count++) enqueue(other * NC + 2, 300);
    wait_loaded();
    wait_cycles(100);

    // Open the link in the cycle after the engine takes the read
    @(posedge clk);
    host_req_valid <= 1'b1;
    host_req_table <= 4'd3;
    host_req_op    <= 0;
    host_req_field <= 0;
    host_req_index <= read * NC + 2;
    host_req_data  <= 0;
    @(posedge clk iff host_req_ready);
    host_req_valid <= 1'b0;
    sh_link_ok <= 1'b1;
    wait_drained(20000);
    if (decision_beam.size() != 10) begin
      fail($sformatf("%0d decisions, expected 10", decision_beam.size()));
    end else if (decision_beam[0] != read) begin
      fail($sformatf("first decision beam %0d, expected beam %0d", decision_beam[0], read));
    end else begin
      $display("[%0d] %s: first decision from beam %0d", cycle, scenario, read);
    end
    check_idle();
    sh_cir_ok <= '1;
    pop_ready_percent = 90;
    event_percent = 90;
    pop_latency = 4;
  endtask

  // A beam passed over in a look while the bank copy changes its weight keeps a deficit
  // that one weight explains. Beam A (weight 500 raised to 1,200, a 1,000-byte head) comes
  // before beam B in the look. With the link held, the copy waits at A's weight word until
  // it takes the engine, and the link opens 0 to 9 cycles after the wait has lasted 8
  // cycles, which puts the first grant around the weight write.
  task automatic weight_raise_at_pass();
    int start = dut.u_beam.pir_beam_reg;
    int first = (start + 1) % NB == 0 ? 1 : (start + 1) % NB;
    int second = (first + 1) % NB;
    int code;
    int hits = 0;
    longint result;
    scenario = "weight raise at a pass";
    $display("[%0d] %s: beams %0d and %0d from beam %0d", cycle, scenario, first, second,
             start);
    clear_records();
    pop_ready_percent = 100;
    event_percent = 100;
    pop_latency = 5;
    sh_cir_ok <= '0;
    for (int delay = 0; delay < 10; delay++) begin
      longint write_cycle = -100;
      longint grant_cycle = -100;
      int passed_deficit = -1;
      set_weight(first, 500);
      sh_link_ok <= 1'b0;
      for (int count = 0; count < 3; count++) enqueue(first * NC + 2, 1000);
      for (int count = 0; count < 3; count++) enqueue(second * NC + 2, 64);
      wait_loaded();
      wait_cycles(20);

      // Write the raise, commit, and open the link after the delay
      host_table = 4'd5;
      host(1, 0, first, 1200, code, result);
      host_table = 4'd3;
      if (code != 0) fail($sformatf("weight write to beam %0d returned %0d", first, code));
      fork
        commit_banks();
        begin
          int waited = 0;
          while (!(dut.u_store.sweep_index_reg == first * NC &&
                   dut.u_store.sweep_stall_reg == 4'd8) && waited < 20000) begin
            @(posedge clk);
            waited++;
          end
          for (int step = 0; step < 40; step++) begin
            if (step == delay) sh_link_ok <= 1'b1;
            @(posedge clk);
            if (dut.u_beam.weight_we && dut.u_beam.weight_beam == first) write_cycle = cycle;
            if (dut.u_beam.grant_take && grant_cycle < 0) grant_cycle = cycle;
            if (dut.commit_fire && passed_deficit < 0 && decision_beam.size() == 0) begin
              @(posedge clk);
              if (decision_beam[0] == second) begin
                passed_deficit = dut.u_beam.beam_deficit_reg[first*17+:17];
              end else begin
                passed_deficit = 0;
              end
            end
          end
        end
      join
      $display("[%0d] %s: delay %0d, first grant %0d cycles after the weight write, first decision beam %0d",
               cycle, scenario, delay, grant_cycle - write_cycle,
               decision_beam.size() ? decision_beam[0] : -1);
      if (grant_cycle < 0) fail("no grant seen");
      if (write_cycle >= 0 && grant_cycle >= write_cycle - 1 && grant_cycle <= write_cycle + 1) begin
        hits++;
      end
      if (passed_deficit == 1200) begin
        fail($sformatf("beam %0d passed over with a deficit of 1,200 for a 1,000-byte head",
                       first));
      end
      wait_drained(20000);
      check_idle();
      clear_records();
    end
    $display("[%0d] %s: %0d first grants within a cycle of the weight write", cycle, scenario,
             hits);
    if (hits == 0) fail("no grant met the weight write");
    set_weight(first, 1500);
    sh_link_ok <= 1'b1;
    sh_cir_ok <= '1;
    pop_ready_percent = 90;
    event_percent = 90;
    pop_latency = 4;
  endtask

  // A quantum cut by the bank copy on a current DRR queue whose turn has not popped
  // makes the queue's head no longer fit, and the beam moves to its next DRR queue. The
  // grants resume after the change, and the look must wait for the move. Beam A (weight
  // 600) has a 1,000-byte head at a quantum cut from 1,500 to 500 and a 200-byte head
  // next on its list, and comes before beam B in the look.
  task automatic quantum_cut_in_copy();
    int start = dut.u_beam.pir_beam_reg;
    int first = (start + 1) % NB;
    int second = (first + 1) % NB;
    int code;
    longint result;
    scenario = "quantum cut in the bank copy";
    $display("[%0d] %s: beams %0d and %0d from beam %0d", cycle, scenario, first, second,
             start);
    clear_records();
    pop_ready_percent = 100;
    event_percent = 100;
    pop_latency = 5;
    sh_cir_ok <= '0;
    set_weight(first, 600);
    set_quantum(first * NC + 2, 1500);
    set_quantum(first * NC + 3, 3000);
    sh_link_ok <= 1'b0;
    enqueue(first * NC + 2, 1000);
    enqueue(first * NC + 3, 200);
    for (int count = 0; count < 3; count++) enqueue(second * NC + 2, 64);
    wait_loaded();
    wait_cycles(20);

    // Cut the quantum, commit, and open the link while the change holds the grants
    host(1, 0, first * NC + 2, 500, code, result);
    if (code != 0) fail($sformatf("quantum write to queue %0d returned %0d", first * NC + 2, code));
    fork
      commit_banks();
      begin
        int waited = 0;
        while (!(dut.u_engine.retune_valid_reg && dut.u_engine.retune_beam_reg == first) &&
               waited < 20000) begin
          @(posedge clk);
          waited++;
        end
        if (waited >= 20000) fail("no quantum change seen");
        sh_link_ok <= 1'b1;
      end
    join
    wait_drained(20000);
    if (decision_beam.size() != 5) begin
      fail($sformatf("%0d decisions, expected 5", decision_beam.size()));
    end else if (decision_beam[0] != first || decision_length[0] != 200) begin
      fail($sformatf("first decision beam %0d with %0d bytes, expected beam %0d with 200",
                     decision_beam[0], decision_length[0], first));
    end else begin
      $display("[%0d] %s: first decision beam %0d with 200 bytes", cycle, scenario, first);
    end
    check_idle();
    set_weight(first, 1500);
    set_quantum(first * NC + 2, 1500);
    set_quantum(first * NC + 3, 1500);
    sh_cir_ok <= '1;
    pop_ready_percent = 90;
    event_percent = 90;
    pop_latency = 4;
  endtask

  // A beam whose DRR head exactly equals its weight joins with the PIR bits low, and the
  // bits rise 0 to 7 cycles after the scheduler takes its arrival. One of the delays puts
  // the first look in the cycle after the load of the beam's queue, which registers the
  // beam eligible and ends its settling. Beam A (weight 1,000, one 1,000-byte packet)
  // comes before beam B (weight 1,500, five 300-byte packets) in the look, and the rule
  // chooses A first at every delay.
  task automatic exact_fit_at_load();
    int hits = 0;
    int used[$];
    scenario = "exact fit at a load";
    $display("[%0d] %s: weight 1,000 and a 1,000-byte head", cycle, scenario);
    pop_ready_percent = 100;
    event_percent = 100;
    pop_latency = 5;
    sh_cir_ok <= '0;
    for (int delay = 0; delay < 8; delay++) begin
      int start = dut.u_beam.pir_beam_reg;
      int first = (start + 1) % NB;
      int second = (start + 2) % NB;
      int beams[] = '{first, second};
      int weights[] = '{1000, 1500};
      int quanta[][NC] = new[2];
      longint load_cycle = -100;
      longint grant_cycle = -100;
      foreach (quanta[index]) begin
        foreach (quanta[index][class_index]) quanta[index][class_index] = 1500;
      end
      used.push_back(first);
      used.push_back(second);
      set_banks(beams, weights, quanta);
      clear_records();

      // Load beam B with the PIR bits low, so that nothing is decided
      sh_pir_ok <= '0;
      for (int count = 0; count < 5; count++) enqueue(second * NC + 2, 300);
      wait_loaded();
      wait_cycles(20);

      // Send beam A's packet and raise the PIR bits after the delay
      enqueue(first * NC + 2, 1000);
      while (!(qe_valid && qe_ready && qe_queue == first * NC + 2)) @(posedge clk);
      for (int step = 0; step < 24; step++) begin
        if (step == delay) sh_pir_ok <= '1;
        @(posedge clk);
        if (dut.u_beam.load_fire && dut.u_beam.load_beam == first && load_cycle < 0) begin
          load_cycle = cycle;
        end
        if (dut.u_beam.grant_take && grant_cycle < 0) grant_cycle = cycle;
      end
      wait_drained(20000);
      $display("[%0d] %s: delay %0d, first grant %0d cycles after beam %0d's load, first decision beam %0d",
               cycle, scenario, delay, grant_cycle - load_cycle, first,
               decision_beam.size() ? decision_beam[0] : -1);
      if (load_cycle < 0 || grant_cycle < 0) fail("no load or no grant seen");
      if (grant_cycle == load_cycle + 1) hits++;
      if (decision_beam.size() != 6) begin
        fail($sformatf("%0d decisions, expected 6", decision_beam.size()));
      end else begin
        replay_beam_order(beams, weights, start, grant_cycle < load_cycle ? first : -1);
      end
      check_idle();
    end
    $display("[%0d] %s: %0d first grants in the cycle after the load", cycle, scenario, hits);
    if (hits == 0) fail("no first grant came in the cycle after the load");

    // Put back the weights and quanta of every beam used
    begin
      int beams[] = new[used.size()];
      int weights[] = new[used.size()];
      int quanta[][NC] = new[used.size()];
      foreach (used[index]) begin
        beams[index] = used[index];
        weights[index] = 1500;
        foreach (quanta[index][class_index]) quanta[index][class_index] = 1500;
      end
      set_banks(beams, weights, quanta);
    end
    sh_cir_ok <= '1;
    pop_ready_percent = 90;
    event_percent = 90;
    pop_latency = 4;
  endtask

  // A beam whose lone packet was just chosen gets its next packet a few cycles later,
  // while three more beams hold a backlog. Every beam has a weight of 64, so the PIR tier
  // moves on at each 64-byte decision and the lone beam is the current beam when its
  // packet arrives. Until the load of that packet the lone beam is not looked at, so the
  // decisions must stay 6 cycles apart. The packet goes straight into the event queue 0 to
  // 2 cycles after the commit, and pops are answered after 2 cycles so that no answer
  // holds it back.
  task automatic arrival_at_emptied_beam();
    localparam int PACKETS = 40;
    localparam int WEIGHT = 64;
    int start = dut.u_beam.pir_beam_reg;
    int lone = (start + 1) % NB;
    int others[3];
    int sent = 1;
    int late = 0;
    int widest = 0;
    int first;
    int last;
    scenario = "arrival at a beam just emptied";
    foreach (others[index]) others[index] = (lone + 1 + index) % NB;
    $display("[%0d] %s: beam %0d alone, beams %0d to %0d backlogged", cycle, scenario, lone,
             others[0], others[2]);
    clear_records();
    pop_ready_percent = 100;
    event_percent = 100;
    pop_latency = 2;
    sh_cir_ok <= '0;
    set_weight(lone, WEIGHT);
    foreach (others[index]) set_weight(others[index], WEIGHT);

    // Load the backlogs with the PIR bits low, then let the decisions run
    sh_pir_ok <= '0;
    foreach (others[index]) begin
      for (int count = 0; count < PACKETS + 10; count++) enqueue(others[index] * NC + 2, 64);
    end
    enqueue(lone * NC + 2, 64);
    wait_loaded();
    wait_cycles(20);
    sh_pir_ok <= '1;

    // Send the lone beam's next packet a little after each of its decisions
    while (sent < PACKETS) begin
      @(posedge clk);
      if (dut.commit_fire && beam_of(dut.commit_queue) == lone) begin
        wait_cycles(sent % 3);

        // Put the arrival straight into the event queue, ahead of the command queue
        #1;
        lists[lone*NC+2].push_back(64);
        event_queue.push_back(lone * NC + 2);
        event_kind.push_back(QEV_APPEND);
        event_length.push_back(64);
        event_length_valid.push_back(1'b1);
        sent++;
      end
    end
    wait_drained(20000);

    // Check the gaps while every backlogged beam still had packets
    first = 4;
    last = 4 * (PACKETS - 2);
    if (decision_beam.size() < last + 1) begin
      fail($sformatf("%0d decisions, expected at least %0d", decision_beam.size(), last + 1));
    end else begin
      for (int index = first; index <= last; index++) begin
        int gap = int'(decision_time[index] - decision_time[index-1]);
        if (gap > 6) late++;
        if (gap > widest) widest = gap;
      end
      $display("[%0d] %s: %0d decisions, %0d more than 6 cycles after the one before, widest gap %0d",
               cycle, scenario, last - first + 1, late, widest);
      if (late != 0) fail($sformatf("%0d decisions more than 6 cycles apart", late));
    end
    check_idle();
    set_weight(lone, 1500);
    foreach (others[index]) set_weight(others[index], 1500);
    sh_cir_ok <= '1;
    pop_ready_percent = 90;
    event_percent = 90;
    pop_latency = 4;
  endtask

  // An arrival at a higher strict class changes the beam's candidate, and a grant in the
  // next cycle reads registers that do not show it yet. The look waits for the move
  // rather than passing the beam over on its DRR head. Beam A (weight 600) has a
  // 1,000-byte DRR head and comes before beam B.
  task automatic arrival_before_grant();
    int start = dut.u_beam.pir_beam_reg;
    int first = (start + 1) % NB;
    int second = (first + 1) % NB;
    scenario = "arrival in the cycle before a grant";
    $display("[%0d] %s: beams %0d and %0d from beam %0d", cycle, scenario, first, second,
             start);
    clear_records();
    pop_ready_percent = 100;
    event_percent = 100;
    pop_latency = 5;
    sh_cir_ok <= '0;
    set_weight(first, 600);
    sh_link_ok <= 1'b0;
    enqueue(first * NC + 2, 1000);
    for (int count = 0; count < 3; count++) enqueue(second * NC + 2, 64);
    wait_loaded();
    wait_cycles(20);

    // Hold the arrival's event, then present it and open the link in the same cycle.
    // The changes wait a step past the clock edge, so that the model's own process has
    // taken that edge with the values before them.
    event_percent = 0;
    enqueue(first * NC, 64);
    while (event_queue.size() == 0) @(posedge clk);
    @(posedge clk);
    #1 event_percent = 100;
    @(posedge clk);
    #1 sh_link_ok = 1'b1;
    wait_drained(20000);
    if (decision_beam.size() != 5) begin
      fail($sformatf("%0d decisions, expected 5", decision_beam.size()));
    end else if (decisions[first].size() == 0 || decision_beam[0] != first ||
                 decisions[first][0] != first * NC) begin
      fail($sformatf("first decision beam %0d, expected queue %0d", decision_beam[0],
                     first * NC));
    end else begin
      $display("[%0d] %s: first decision from queue %0d", cycle, scenario, first * NC);
    end
    check_idle();
    set_weight(first, 1500);
    sh_cir_ok <= '1;
    pop_ready_percent = 90;
    event_percent = 90;
    pop_latency = 4;
  endtask

  // Arrivals at the other queues of the chosen beam leave its decision standing
  int aside_events = 0;
  int aside_cancels = 0;
  bit aside_capture = 1'b0;

  always @(posedge clk) begin
    if (dut.u_beam.grant_valid_reg && dut.u_beam.grant_pop_reg) begin
      aside_capture <= dut.event_fire && beam_of(qe_queue) == dut.u_beam.grant_beam_reg &&
                       class_of(qe_queue) != dut.cur_class_reg[dut.u_beam.grant_beam_reg*CLASS_W+:CLASS_W];
    end else begin
      aside_capture <= 1'b0;
    end
    if (aside_capture) begin
      aside_events++;
      if (dut.u_beam.slot_valid_reg && !dut.commit_fire) aside_cancels++;
    end
  end

  task automatic arrivals_beside_decisions();
    real rate;
    scenario = "arrivals beside decisions";
    $display("[%0d] %s", cycle, scenario);
    clear_records();
    pop_ready_percent = 100;
    event_percent = 100;
    pop_latency = 5;
    aside_events = 0;
    aside_cancels = 0;
    for (int count = 0; count < 600; count++) begin
      enqueue(6 * NC + 2 + count % 6, 64);
      wait_cycles(6);
    end
    wait_drained(20000);
    rate = real'(decision_time[decision_time.size()-1] - decision_time[0]) /
        real'(decision_time.size() - 1);
    $display("[%0d] %s: %0d decisions, %f cycles a decision, %0d arrivals in a capture cycle, %0d cancelled",
             cycle, scenario, decision_beam.size(), rate, aside_events, aside_cancels);
    if (decision_beam.size() != 600) fail($sformatf("%0d decisions, expected 600", decision_beam.size()));
    if (rate > 6.02) fail($sformatf("%f cycles a decision with arrivals every 6 cycles", rate));
    if (aside_events < 20) fail($sformatf("only %0d arrivals in a capture cycle", aside_events));
    if (aside_cancels != 0) fail($sformatf("%0d decisions cancelled by arrivals", aside_cancels));
    check_idle();
    pop_ready_percent = 90;
    event_percent = 90;
    pop_latency = 4;
  endtask

  // Count the arrivals at a higher strict class of the granted beam that the scheduler
  // takes in the grant or the capture cycle, and the decisions that they cancel
  int strict_grant_events = 0;
  int strict_capture_events = 0;
  int strict_cancels = 0;
  bit strict_last_event = 1'b0;
  int strict_last_queue = 0;
  bit strict_watch = 1'b0;

  always @(posedge clk) begin
    automatic int granted = dut.u_beam.grant_beam_reg;
    automatic int granted_class = dut.cur_class_reg[granted*CLASS_W+:CLASS_W];
    automatic bit grant_hit = strict_last_event && beam_of(strict_last_queue) == granted &&
                              class_of(strict_last_queue) < granted_class;
    automatic bit capture_hit = dut.event_fire && qe_kind == QEV_APPEND &&
                                beam_of(qe_queue) == granted && class_of(qe_queue) < granted_class;
    strict_last_event <= dut.event_fire && qe_kind == QEV_APPEND;
    strict_last_queue <= qe_queue;
    if (dut.u_beam.grant_valid_reg && dut.u_beam.grant_pop_reg && (grant_hit || capture_hit)) begin
      if (grant_hit) strict_grant_events++;
      if (capture_hit) strict_capture_events++;
      strict_watch <= 1'b1;
    end else begin
      strict_watch <= 1'b0;
    end
    if (strict_watch && !dut.commit_fire) strict_cancels++;
  end

  // A class 0 packet arrives at beam 9 a few cycles after the commit of the beam before
  // it in the round robin, so that the scheduler takes it after beam 9's grant. Each
  // such arrival must leave the decision standing and take the beam at its next
  // decision, and the decisions of the four backlogged beams stay 6 cycles apart.
  task automatic strict_beside_grant();
    localparam int FIRST = 9;
    localparam int BEAMS = 4;
    localparam int PACKETS = 150;
    int strict = FIRST * NC;
    int last_beam = FIRST + BEAMS - 1;
    int added = 0;
    int late = 0;
    int widest = 0;
    int stop;
    scenario = "strict arrivals at the granted beam";
    $display("[%0d] %s: beams %0d to %0d, class 0 arrivals at beam %0d", cycle, scenario,
             FIRST, last_beam, FIRST);
    clear_records();
    pop_ready_percent = 100;
    event_percent = 100;
    pop_latency = 2;
    strict_grant_events = 0;
    strict_capture_events = 0;
    strict_cancels = 0;

    // Load the class 2 backlogs under xoff, then let the round robin run
    xoff <= '1;
    for (int count = 0; count < PACKETS; count++) begin
      for (int beam = FIRST; beam < FIRST + BEAMS; beam++) enqueue(beam * NC + 2, 64);
    end
    wait_loaded();
    wait_cycles(20);
    xoff <= '0;

    // Put each arrival straight into the event queue 2 or 3 cycles after the commit, which
    // the scheduler takes in the grant or the capture cycle of beam 9
    while (decision_beam.size() < BEAMS * (PACKETS - 10)) begin
      @(posedge clk);
      if (dut.commit_fire && beam_of(dut.commit_queue) == last_beam && lists[strict].size() == 0) begin
        wait_cycles(2 + added % 2);
        #1;
        lists[strict].push_back(64);
        event_queue.push_back(strict);
        event_kind.push_back(QEV_APPEND);
        event_length.push_back(64);
        event_length_valid.push_back(1'b1);
        added++;
      end
    end
    stop = decision_time.size() - 1;
    wait_drained(20000);

    // Check the pace while every beam still had class 2 packets
    for (int index = 1; index <= stop; index++) begin
      int gap = int'(decision_time[index] - decision_time[index-1]);
      if (gap > 6) late++;
      if (gap > widest) widest = gap;
    end
    $display("[%0d] %s: %0d arrivals, %0d taken in a grant cycle and %0d in a capture cycle, %0d decisions cancelled",
             cycle, scenario, added, strict_grant_events, strict_capture_events, strict_cancels);
    $display("[%0d] %s: %0d decisions, %0d more than 6 cycles after the one before, widest gap %0d",
             cycle, scenario, stop + 1, late, widest);
    if (decisions[FIRST].size() != PACKETS + added) begin
      fail($sformatf("beam %0d: %0d decisions, expected %0d", FIRST, decisions[FIRST].size(),
                     PACKETS + added));
    end
    if (strict_grant_events < 5 || strict_capture_events < 5) begin
      fail("too few arrivals in the grant and capture cycles");
    end
    if (strict_cancels != 0) fail($sformatf("%0d decisions cancelled", strict_cancels));
    if (late != 0) fail($sformatf("%0d decisions more than 6 cycles apart", late));
    check_idle();
    pop_ready_percent = 90;
    event_percent = 90;
    pop_latency = 4;
  endtask

  // Count the cycles in which a PIR grant waits for a settling beam
  int pir_waits = 0;
  int pir_dirty_waits = 0;

  always @(posedge clk) begin
    if (rst_n && !dp_rst && dut.u_beam.gap_reg == 3 && !dut.u_beam.grant_valid_reg &&
        !dut.u_beam.slot_valid_reg && !dut.u_beam.cir_any && dut.u_beam.pir_found &&
        !dut.u_beam.pir_any) begin
      pir_waits++;
      if ((dut.u_beam.pir_first & dut.dirty_reg) != 0) pir_dirty_waits++;
    end
  end

  // A class 2 packet that starts the DRR list of a beam whose class 0 still has packets
  // leaves the beam's candidate as it was, so the PIR decisions go on without a wait.
  // Each of eight backlogged beams gets one such packet just after a decision of its own.
  task automatic first_join_in_turn();
    localparam int FIRST = 20;
    localparam int BEAMS = 8;
    localparam int PACKETS = 40;
    bit joined[NB];
    int added = 0;
    int late = 0;
    int widest = 0;
    int stop;
    scenario = "DRR list started beside a strict backlog";
    $display("[%0d] %s: beams %0d to %0d", cycle, scenario, FIRST, FIRST + BEAMS - 1);
    clear_records();
    pop_ready_percent = 100;
    event_percent = 100;
    pop_latency = 5;
    sh_cir_ok <= '0;
    pir_waits = 0;
    pir_dirty_waits = 0;
    foreach (joined[beam]) joined[beam] = 1'b0;

    // Load the class 0 backlogs under xoff, then let the PIR tier run
    xoff <= '1;
    for (int count = 0; count < PACKETS; count++) begin
      for (int beam = FIRST; beam < FIRST + BEAMS; beam++) enqueue(beam * NC, 64);
    end
    wait_loaded();
    wait_cycles(20);
    xoff <= '0;

    // Put each class 2 packet straight into the event queue after a class 0 commit
    while (decision_beam.size() < BEAMS * PACKETS - 10) begin
      @(posedge clk);
      if (dut.commit_fire && class_of(dut.commit_queue) == 0 &&
          !joined[beam_of(dut.commit_queue)] && decisions[beam_of(dut.commit_queue)].size() > 2) begin
        automatic int queue = dut.commit_queue + 2;
        joined[beam_of(dut.commit_queue)] = 1'b1;
        #1;
        lists[queue].push_back(64);
        event_queue.push_back(queue);
        event_kind.push_back(QEV_APPEND);
        event_length.push_back(64);
        event_length_valid.push_back(1'b1);
        added++;
      end
    end
    stop = decision_time.size() - 1;
    wait_drained(20000);
    for (int index = 1; index <= stop; index++) begin
      int gap = int'(decision_time[index] - decision_time[index-1]);
      if (gap > 6) late++;
      if (gap > widest) widest = gap;
    end
    $display("[%0d] %s: %0d packets added, %0d PIR waits at marked beams, %0d decisions more than 6 cycles after the one before, widest gap %0d",
             cycle, scenario, added, pir_dirty_waits, late, widest);
    if (added != BEAMS) fail($sformatf("%0d class 2 packets added, expected %0d", added, BEAMS));
    if (late != 0) fail($sformatf("%0d decisions more than 6 cycles apart", late));
    check_idle();
    sh_cir_ok <= '1;
    pop_ready_percent = 90;
    event_percent = 90;
    pop_latency = 4;
  endtask

  // A commit that leaves the quanta as they are must not hold the grants. Every beam
  // holds a loaded class 2 queue whose turn has not popped, which the bank copy refreshes.
  // A changed quantum still holds them for its retune.
  task automatic commit_unchanged_quanta();
    localparam int RETUNE_CYCLES = 3;
    int changed_beam = 5;
    int changed = changed_beam * NC + 2;
    int held;
    bit copying;
    int code;
    longint result;
    scenario = "commit of unchanged quanta";
    $display("[%0d] %s", cycle, scenario);
    clear_records();
    xoff <= '1;
    for (int beam = 0; beam < NB; beam++) enqueue(beam * NC + 2, 64);
    wait_loaded();
    wait_cycles(100);
    for (int beam = 0; beam < NB; beam++) begin
      if (!dut.u_state.cur_valid_reg[beam] || dut.u_state.turn_reg[beam] ||
          dut.u_state.cur_class_reg[beam*CLASS_W+:CLASS_W] != 2) begin
        fail($sformatf("beam %0d has no class 2 turn waiting", beam));
      end
    end

    // Count the held cycles of a commit with nothing written, then of one quantum change
    for (int round = 0; round < 2; round++) begin
      if (round == 1) begin
        host(1, 0, changed, 1000, code, result);
        if (code != 0) fail($sformatf("quantum write to queue %0d returned %0d", changed, code));
      end
      held = 0;
      copying = 1'b1;
      fork
        begin
          commit_banks();
          copying = 1'b0;
        end
        while (copying) begin
          @(posedge clk);
          if (dut.u_engine.retune_hold) held++;
        end
      join
      $display("[%0d] %s: grants held %0d cycles", cycle, scenario, held);
      if (held != round * RETUNE_CYCLES) begin
        fail($sformatf("grants held %0d cycles in the copy, expected %0d", held,
                       round * RETUNE_CYCLES));
      end
    end
    if (dut.u_state.quantum_reg[changed_beam*16+:16] != 1000) fail("changed quantum not in force");

    xoff <= '0;
    wait_drained(20000);
    if (decision_time.size() != NB) fail("not every packet was chosen");
    check_idle();
    set_quantum(changed, 1500);
  endtask

  // A bank copy must not hold or delay a grant at a beam whose weight and quanta were
  // not written since the copy before. One 64-byte packet every 6 cycles goes to class 2
  // of each beam in turn, so every decision needs the load of a beam that the copy reads
  // may meet. Through a copy with nothing written the decisions must stay 6 cycles apart
  // and no later after their arrival than before the commit.
  task automatic copy_beside_arrivals();
    localparam int PACKETS = 900;
    localparam int COMMIT_AT = 1200;
    longint append_time[NQ];
    longint commit_cycle = -1;
    longint end_cycle = -1;
    bit watching = 1'b1;
    int before_most = 0;
    int copy_most = 0;
    int first = -1;
    int late = 0;
    scenario = "arrivals through a bank copy";
    $display("[%0d] %s", cycle, scenario);
    clear_records();
    pop_ready_percent = 100;
    event_percent = 100;
    sh_cir_ok <= '0;
    fork
      begin
        for (int count = 0; count < PACKETS; count++) begin
          enqueue((count % NB) * NC + 2, 64);
          wait_cycles(6);
        end
      end
      begin
        wait_cycles(COMMIT_AT);
        first = decision_time.size();
        commit_pulse <= 1'b1;
        @(posedge clk);
        commit_pulse <= 1'b0;
        commit_cycle = cycle;
        @(posedge clk);
        while (shadow_busy) @(posedge clk);
        end_cycle = cycle;
      end

      // Take each decision's delay from the scheduler's take of its packet's arrival
      while (watching) begin
        @(negedge clk);
        if (qe_valid && qe_ready && qe_kind == QEV_APPEND) append_time[qe_queue] = cycle;
        if (dut.commit_fire) begin
          int delay = int'(cycle - append_time[dut.commit_queue]);
          if (commit_cycle < 0 && cycle > COMMIT_AT / 2 && delay > before_most) before_most = delay;
          if (commit_cycle >= 0 && end_cycle < 0 && delay > copy_most) copy_most = delay;
        end
        if (end_cycle >= 0) watching = 1'b0;
      end
    join
    for (int index = first > 0 ? first : 1; index < decision_time.size(); index++) begin
      if (decision_time[index] <= end_cycle && decision_time[index] - decision_time[index-1] > 6) begin
        late++;
      end
    end
    $display("[%0d] %s: copy of %0d cycles, %0d decisions more than 6 cycles apart, delay at most %0d cycles before the commit and %0d in the copy",
             cycle, scenario, end_cycle - commit_cycle, late, before_most, copy_most);
    if (late != 0) fail($sformatf("%0d decisions more than 6 cycles apart in the copy", late));
    if (copy_most > before_most) begin
      fail($sformatf("decisions %0d cycles after their arrival in the copy, %0d before it",
                     copy_most, before_most));
    end
    wait_drained(200000);
    check_idle();
    sh_cir_ok <= '1;
    pop_ready_percent = 90;
    event_percent = 90;
  endtask

  // A copy that carries a new weight for one beam still makes it settle and applies the
  // weight. Every beam has a weight of 64 and a backlog of 64-byte packets, so the PIR
  // tier moves to the next beam at every decision. The beam raised to 192 must send
  // three packets in each round that starts after the copy.
  task automatic copy_of_one_weight();
    localparam int PACKETS = 30;
    localparam int WEIGHT = 64;
    localparam int RAISED = 192;
    localparam int ROUNDS = 2;
    int raised_beam = 11;
    int code;
    longint result;
    longint end_cycle;
    int position = -1;
    bit wrong = 1'b0;
    scenario = "bank copy of one weight";
    $display("[%0d] %s", cycle, scenario);
    clear_records();
    pop_ready_percent = 100;
    event_percent = 100;
    sh_cir_ok <= '0;
    host_table = 4'd5;
    for (int beam = 0; beam < NB; beam++) begin
      host(1, 0, beam, WEIGHT, code, result);
      if (code != 0) fail($sformatf("weight write to beam %0d returned %0d", beam, code));
    end
    host_table = 4'd3;
    commit_banks();
    xoff <= '1;
    for (int count = 0; count < PACKETS; count++) begin
      for (int beam = 0; beam < NB; beam++) enqueue(beam * NC + 2, 64);
      enqueue(raised_beam * NC + 2, 64);
    end
    wait_loaded();
    wait_cycles(100);
    xoff <= '0;
    while (decision_time.size() < 2 * NB) @(posedge clk);

    // Raise the weight and commit while the decisions go on
    host_table = 4'd5;
    host(1, 0, raised_beam, RAISED, code, result);
    host_table = 4'd3;
    if (code != 0) fail($sformatf("weight write to beam %0d returned %0d", raised_beam, code));
    commit_banks();
    end_cycle = cycle;

    // Check the rounds that start after the copy: each beam once, the raised one three times
    wait_cycles(12 * ROUNDS * (NB + 2));
    for (int index = 0; index < decision_beam.size() && position < 0; index++) begin
      if (decision_time[index] > end_cycle && decision_beam[index] == (raised_beam + 1) % NB) begin
        position = index;
      end
    end
    if (position < 0 || position + ROUNDS * (NB + 2) > decision_beam.size()) begin
      fail("too few decisions after the copy");
    end else begin
      for (int step = 0; step < ROUNDS * (NB + 2) && !wrong; step++) begin
        int offset = step % (NB + 2);
        int expected = (raised_beam + 1 + (offset < NB - 1 ? offset : NB - 1)) % NB;
        if (decision_beam[position+step] != expected) begin
          fail($sformatf("decision %0d after the copy went to beam %0d, expected beam %0d",
                         position + step, decision_beam[position+step], expected));
          wrong = 1'b1;
        end
      end
      if (!wrong) begin
        $display("[%0d] %s: beam %0d sends %0d packets a round after the copy", cycle, scenario,
                 raised_beam, RAISED / WEIGHT);
      end
    end

    wait_drained(200000);
    check_idle();
    host_table = 4'd5;
    for (int beam = 0; beam < NB; beam++) begin
      host(1, 0, beam, 1500, code, result);
      if (code != 0) fail($sformatf("weight write to beam %0d returned %0d", beam, code));
    end
    host_table = 4'd3;
    commit_banks();
    sh_cir_ok <= '1;
    pop_ready_percent = 90;
    event_percent = 90;
  endtask

  initial begin
    rst_n = 1'b0;
    dp_rst = 1'b0;
    xoff = '0;
    sh_queue_ok = '1;
    sh_cir_ok = '1;
    sh_pir_ok = '1;
    sh_link_ok = 1'b1;
    qq_valid = 1'b0;
    qq_queue = '0;
    commit_pulse = 1'b0;
    fq_block_valid = 1'b0;
    fq_block_queue = '0;
    fq_resume_valid = 1'b0;
    fq_resume_queue = '0;
    host_req_valid = 1'b0;
    host_req_table = '0;
    host_req_op = '0;
    host_req_field = '0;
    host_req_index = '0;
    host_req_data = '0;
    ob_valid = 1'b0;
    ob_beam = '0;
    ob_bytes = '0;
    sc_valid = 1'b0;
    sc_beam = '0;
    sc_length = '0;
    sc_sent = '0;
    qe_queue = '0;
    qe_kind = '0;
    qe_length = '0;
    qe_length_valid = 1'b0;
    reset_models();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    scenario = "initialization";
    expect_host(0, 0, 3, 0, 1, 0);
    wait_init();
    $display("[%0d] initialization done", cycle);

    // Run the arrival before a grant and the arrival at a beam just emptied alone when
    // asked, because the window of the first is still open
    if ($test$plusargs("arrival_window")) begin
      arrival_before_grant();
    end else if ($test$plusargs("emptied_beam")) begin
      arrival_at_emptied_beam();
    end else begin
      host_checks();
      worked_example();
      jumbo_behind_small_quantum();
      preloaded_order("preloaded DRR order", 4, 120, 1, 3000, 1'b0);
      preloaded_order("preloaded strict and DRR order", 6, 100, 1, 9216, 1'b1);
      byte_shares();
      single_queue_rate(40, 1000, 6.02);
      single_queue_rate(43, 1000, 6.3);
      many_queue_rate(16, 60);
      turn_per_pop();
      turn_change_rate(2);
      turn_change_rate(5);
      live_traffic("strict priority and xoff", 3000, 32, 20, 1500);
      deq_stall_percent = 30;
      live_traffic("unfinished bytes limit", 600, 4, 0, 9216);
      deq_stall_percent = 0;
      age_drop_percent = 5;
      abort_percent = 5;
      live_traffic("age drops and aborts", 1500, 16, 10, 4000);
      age_drop_percent = 0;
      abort_percent = 0;
      flush_middle();
      reset_in_traffic(1'b0);
      reset_in_traffic(1'b1);
      quantum_before_turn();
      quantum_cut_before_turn();
      commit_unchanged_quanta();
      copy_beside_arrivals();
      copy_of_one_weight();
      beam_host_checks();
      beam_tiers();
      beam_shares(5, 1200);
      beam_shares(14, 200);
      weight_cut_at_grant();
      flush_with_pop_in_flight();
      rate_gating();
      quarantine_queue();
      commit_in_traffic();
      strict_answer_wait();
      last_answer_no_wait(22, 2);
      last_answer_no_wait(24, 0);
      strict_last_pop_pace();
      arrivals_beside_decisions();
      strict_beside_grant();
      first_join_in_turn();
      parked_release();
      strict_bucket_move();
      read_in_flight();
      weight_raise_at_pass();
      quantum_cut_in_copy();
      drr_walk_order(600);
      drr_walk_order(600);
      exact_fit_at_load();
    end

    $display("[%0d] longest bank copy after a commit: %0d cycles", cycle, copy_most);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("%0d errors", errors);
      $display("TEST FAILED");
    end
    $finish;
  end


  // Offer one 64-byte packet every 6 cycles to class 2 of each beam in turn and commit
  // the banks in the middle. Decisions must keep pace with the arrivals while the banks
  // are copied.
  task automatic commit_in_traffic();
    localparam int PACKETS = 2000;
    localparam int COMMIT_AT = 5000;
    localparam int WINDOW = 1000;
    longint commit_cycle = 0;
    longint earlier;
    int in_window;
    int copy_cycles = 0;
    scenario = "decisions during a bank copy";
    $display("[%0d] %s", cycle, scenario);
    clear_records();
    pop_ready_percent = 100;
    event_percent = 100;
    fork
      begin
        for (int count = 0; count < PACKETS; count++) begin
          enqueue((count % NB) * NC + 2, 64);
          wait_cycles(6);
        end
      end
      begin
        wait_cycles(COMMIT_AT);
        earlier = total_decisions;
        commit_pulse <= 1'b1;
        @(posedge clk);
        commit_pulse <= 1'b0;
        commit_cycle = cycle;
        wait_cycles(WINDOW);
        in_window = int'(total_decisions - earlier);
        $display("[%0d] %s: %0d decisions in the %0d cycles after the commit", cycle,
                 scenario, in_window, WINDOW);
        if (in_window < WINDOW / 6 - 1) begin
          fail($sformatf("%0d decisions in %0d cycles after a commit, at least %0d expected",
                         in_window, WINDOW, WINDOW / 6 - 1));
        end
        while (shadow_busy) @(posedge clk);
        copy_cycles = int'(cycle - commit_cycle);
        $display("[%0d] %s: bank copy took %0d cycles", cycle, scenario, copy_cycles);
      end
    join
    if (copy_cycles > copy_most) copy_most = copy_cycles;
    wait_drained(200000);
    if (decision_time.size() != PACKETS) fail("not every packet was chosen");
    check_idle();
    pop_ready_percent = 90;
    event_percent = 90;
  endtask

endmodule
