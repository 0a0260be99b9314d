// Enqueue unit test

`timescale 1ns / 1ps

module mtm_enq_tb #(
    parameter int QUEUE_W = 8,
    parameter int BEAM_W  = 5,
    parameter int BUF_W   = 15,
    parameter int REC_W   = 14,
    parameter int PACKETS = 1500
);

  localparam int CLASS_W = QUEUE_W - BEAM_W;
  localparam int NUM_BEAMS = 1 << BEAM_W;
  localparam int TOTAL_BUFFERS = 1 << BUF_W;
  localparam int TOTAL_RECORDS = 1 << REC_W;
  localparam int MAX_PACKET = 9216;
  localparam int MAX_OUTSTANDING = 32;
  localparam int WATCHDOG = 3000000;
  localparam int STOP_BOUND = 1000;
  localparam logic [8:0] BASE = 9'h15A;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  // Ports
  logic                        rst_n;
  logic                        dp_rst;
  logic                        dp_stop;
  wire                         init_done;
  wire                         idle;
  wire                         fatal;
  logic [                 9:0] time_now;
  logic                        pk_valid;
  wire                         pk_ready;
  logic [               127:0] pk_data;
  logic [                15:0] pk_keep;
  logic                        pk_last;
  logic                        pk_len_error;
  logic                        pk_first;
  logic [         CLASS_W-1:0] pk_class;
  logic [       NUM_BEAMS-1:0] pk_copy_mask;
  logic [                 5:0] pk_copies;
  logic [         QUEUE_W-1:0] pk_owner;
  logic [                13:0] pk_length;
  logic [                 1:0] pk_color;
  logic                        ab_valid;
  wire                         ab_ready;
  logic [           BUF_W-1:0] ab_buffer;
  wire                         lw_valid;
  logic                        lw_ready;
  wire  [           BUF_W-1:0] lw_buffer;
  wire  [           BUF_W-1:0] lw_next;
  wire                         cr_valid;
  logic                        cr_ready;
  wire  [           BUF_W-1:0] cr_head;
  wire  [                 5:0] cr_count;
  wire  [           BUF_W-1:0] cr_tail;
  wire                         cr_tail_valid;
  wire                         awvalid;
  logic                        awready;
  wire  [                 3:0] awid;
  wire  [                31:0] awaddr;
  wire  [                 7:0] awlen;
  wire  [                 2:0] awsize;
  wire  [                 1:0] awburst;
  wire                         wvalid;
  logic                        wready;
  wire  [               127:0] wdata;
  wire  [                15:0] wstrb;
  wire                         wlast;
  logic                        bvalid;
  wire                         bready;
  logic [                 1:0] bresp;
  wire                         eq_valid;
  logic                        eq_ready;
  wire  [         QUEUE_W-1:0] eq_queue;
  wire  [           REC_W-1:0] eq_record;
  wire  [                13:0] eq_length;
  logic                        rr_req_valid;
  wire                         rr_req_ready;
  logic [           REC_W-1:0] rr_req_record;
  wire                         rr_rsp_valid;
  wire  [           BUF_W-1:0] rr_rsp_head;
  wire  [                13:0] rr_rsp_length;
  wire  [                 9:0] rr_rsp_time;
  wire                         rr_rsp_aged;
  wire  [                 1:0] rr_rsp_color;
  wire                         rr_rsp_error;
  logic                        dd_valid;
  wire                         dd_ready;
  logic [           REC_W-1:0] dd_record;
  logic [         QUEUE_W-1:0] dd_queue;
  logic [      `MTM_LEN_W-1:0] dd_length;
  logic [           BUF_W-1:0] dd_tail;
  logic                        dd_tail_valid;
  logic                        dd_poison;
  logic                        qd_valid;
  wire                         qd_ready;
  logic [           REC_W-1:0] qd_record;
  logic [         QUEUE_W-1:0] qd_queue;
  logic [      `MTM_LEN_W-1:0] qd_length;
  wire                         rl_valid;
  logic                        rl_ready;
  wire  [         QUEUE_W-1:0] rl_queue;
  wire  [                13:0] rl_length;
  wire                         rl_copy;
  wire                         rl_entry;
  wire                         rl_free;
  wire  [         QUEUE_W-1:0] rl_owner;
  wire                         ev_valid;
  wire  [                 2:0] ev_kind;
  wire  [                 2:0] ev_reason;
  wire  [         QUEUE_W-1:0] ev_queue;
  wire  [                 1:0] ev_color;
  wire  [                13:0] ev_length;
  logic                        ev_free;
  logic                        qman_ev_room;

  mtm_enq #(
      .QUEUE_W(QUEUE_W),
      .BEAM_W (BEAM_W),
      .BUF_W  (BUF_W),
      .REC_W  (REC_W)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .dp_rst         (dp_rst),
      .dp_stop        (dp_stop),
      .init_done      (init_done),
      .idle           (idle),
      .fatal          (fatal),
      .cfg_buffer_base(BASE),
      .time_now       (time_now),
      .cfg_age_limit  ('0),
      .pk_valid       (pk_valid),
      .pk_ready       (pk_ready),
      .pk_data        (pk_data),
      .pk_keep        (pk_keep),
      .pk_last        (pk_last),
      .pk_len_error   (pk_len_error),
      .pk_first       (pk_first),
      .pk_class       (pk_class),
      .pk_copy_mask   (pk_copy_mask),
      .pk_copies      (pk_copies),
      .pk_owner       (pk_owner),
      .pk_length      (pk_length),
      .pk_color       (pk_color),
      .ab_valid       (ab_valid),
      .ab_ready       (ab_ready),
      .ab_buffer      (ab_buffer),
      .lw_valid       (lw_valid),
      .lw_ready       (lw_ready),
      .lw_buffer      (lw_buffer),
      .lw_next        (lw_next),
      .cr_valid       (cr_valid),
      .cr_ready       (cr_ready),
      .cr_head        (cr_head),
      .cr_count       (cr_count),
      .cr_tail        (cr_tail),
      .cr_tail_valid  (cr_tail_valid),
      .m_axi_awvalid  (awvalid),
      .m_axi_awready  (awready),
      .m_axi_awid     (awid),
      .m_axi_awaddr   (awaddr),
      .m_axi_awlen    (awlen),
      .m_axi_awsize   (awsize),
      .m_axi_awburst  (awburst),
      .m_axi_wvalid   (wvalid),
      .m_axi_wready   (wready),
      .m_axi_wdata    (wdata),
      .m_axi_wstrb    (wstrb),
      .m_axi_wlast    (wlast),
      .m_axi_bvalid   (bvalid),
      .m_axi_bready   (bready),
      .m_axi_bid      (4'd0),
      .m_axi_bresp    (bresp),
      .qman_ev_room   (qman_ev_room),
      .eq_valid       (eq_valid),
      .eq_ready       (eq_ready),
      .eq_queue       (eq_queue),
      .eq_record      (eq_record),
      .eq_length      (eq_length),
      .rr_req_valid   (rr_req_valid),
      .rr_req_ready   (rr_req_ready),
      .rr_req_record  (rr_req_record),
      .rr_rsp_valid   (rr_rsp_valid),
      .rr_rsp_head    (rr_rsp_head),
      .rr_rsp_length  (rr_rsp_length),
      .rr_rsp_time    (rr_rsp_time),
      .rr_rsp_aged    (rr_rsp_aged),
      .rr_rsp_color   (rr_rsp_color),
      .rr_rsp_error   (rr_rsp_error),
      .dd_valid       (dd_valid),
      .dd_ready       (dd_ready),
      .dd_record      (dd_record),
      .dd_queue       (dd_queue),
      .dd_length      (dd_length),
      .dd_tail        (dd_tail),
      .dd_tail_valid  (dd_tail_valid),
      .dd_poison      (dd_poison),
      .qd_valid       (qd_valid),
      .qd_ready       (qd_ready),
      .qd_record      (qd_record),
      .qd_queue       (qd_queue),
      .qd_reason      (`MTM_DROP_FLUSH),
      .qd_length      (qd_length),
      .rl_valid       (rl_valid),
      .rl_ready       (rl_ready),
      .rl_queue       (rl_queue),
      .rl_length      (rl_length),
      .rl_copy        (rl_copy),
      .rl_entry       (rl_entry),
      .rl_free        (rl_free),
      .rl_owner       (rl_owner),
      .ev_valid       (ev_valid),
      .ev_kind        (ev_kind),
      .ev_reason      (ev_reason),
      .ev_queue       (ev_queue),
      .ev_color       (ev_color),
      .ev_length      (ev_length),
      .ev_free        (ev_free),
      .sc_req_valid   (1'b0),
      .sc_req_ready   (),
      .sc_req_index   ('0),
      .sc_rsp_valid   (),
      .sc_rsp_single  (),
      .sc_rsp_double  (),
      .inject_arm     (1'b0),
      .inject_double  (1'b0),
      .inject_done    (),
      .dec_error_valid (),
      .dec_error_record(),
      .dec_error_queue (),
      .held_count     ()
  );

  // One packet as the test sees it
  class Packet;
    int id;
    int length;
    int beats_total;
    int beats_sent;
    int written;
    int buffers;
    bit len_error;
    int bad_burst;
    bit [NUM_BEAMS-1:0] mask;
    int klass;
    int owner;
    int color;
    int copies;
    int queues[$];
    int bufs[$];
    int links;
    int last_keep;
    bit responses_done;
    int time_low;
    int record;
    int live;
    bit poisoned;
    int enqueued;
    int upset;
    bit starved;
  endclass

  // One write burst as the test expects it
  class Burst;
    Packet packet;
    int index;
    int beats;
    bit error;
  endclass

  class Decrement;
    Packet packet;
    int queue;
    bit via_dd;
    bit poison;
    bit tail_valid;
    int due;
  endclass

  class Release;
    int queue;
    int length;
    bit copy;
    bit entry;
    bit free;
    int owner;
  endclass

  class Chain;
    int head;
    int count;
    int tail;
    bit tail_valid;
    Packet packet;
  endclass

  int errors = 0;
  int cycle = 0;
  int epoch = 0;

  // Knobs
  int source_gap = 20;
  int start_spacing = 0;
  int aw_gap = 20;
  int w_gap = 20;
  int b_latency_min = 1;
  int b_latency_max = 40;
  int sink_gap = 20;
  int buffer_gap = 5;
  int decrement_delay = 200;
  int error_percent = 12;
  int multicast_percent = 25;
  bit hold_decrements = 1'b0;
  int upset_next = 0;
  int upsets_done = 0;
  int buffer_budget = -1;
  bit records_gone = 1'b0;
  bit enqueue_stopped = 1'b0;

  // Test state
  Packet send_queue[$];
  Packet current;
  int current_beat = 0;
  int last_start = -100;
  Burst handout_expect[$];
  Burst aw_expect[$];
  Burst w_expect[$];
  int w_beat = 0;
  Burst b_expect[$];
  int b_due[$];
  int aw_done = 0;
  int w_done = 0;
  int b_scheduled = 0;
  int outstanding = 0;
  int max_outstanding = 0;
  int pool[$];
  int lw_expect_buffer[$];
  int lw_expect_next[$];
  Packet lw_expect_packet[$];
  Packet visible_expect[$];
  int copy_cursor = 0;
  Release release_expect[$];
  Chain chain_expect[$];
  int drops_expected = 0;
  int drops_seen = 0;
  int qd_events = 0;
  int qd_taken = 0;
  int event_held = 0;
  int event_peak = 0;

  // Model the statistics unit: an event FIFO of 16 that keeps its events through dp_rst
  // and takes one every other cycle at most, and a qman FIFO whose room comes and goes
  always @(posedge clk) begin
    if (!rst_n) begin
      event_held = 0;
      ev_free <= 1'b0;
      qman_ev_room <= 1'b1;
    end else begin
      ev_free <= 1'b0;
      if (event_held > 0 && cycle % 2 == 0 && pass(sink_gap)) begin
        event_held--;
        ev_free <= 1'b1;
      end
      if (ev_valid) begin
        event_held++;
        if (event_held > 16) fail("an event found the statistics FIFO full");
      end
      if (event_held > event_peak) event_peak = event_held;
      qman_ev_room <= pass(sink_gap);
    end
  end
  Packet record_owner[int];
  Packet rr_queue[$];
  Packet rr_expect[$];
  bit rr_queue_first[$];
  bit rr_expect_first[$];
  Decrement dec_queue[$];
  int packets_sent = 0;
  int packets_done = 0;
  int leaked_buffers = 0;
  int eq_count = 0;
  int ok_packets = 0;
  int abandoned_packets = 0;
  int next_id = 0;

  function automatic void fail(string text);
    $error("[%0d] %s", cycle, text);
    errors++;
  endfunction

  function automatic bit pass(int gap);
    return $urandom_range(99) >= gap;
  endfunction

  // Payload of a beat, derived from the packet and beat number
  function automatic logic [127:0] beat_data(int id, int beat);
    logic [127:0] value;
    for (int word = 0; word < 4; word++) begin
      value[32*word+:32] = (id * 32'h9E3779B1) ^ (beat * 32'h85EBCA77) ^ (word * 32'hC2B2AE3D) ^
          32'h27D4EB2F;
    end
    return value;
  endfunction

  function automatic logic [15:0] lanes(int bytes);
    if (bytes >= 16) return 16'hFFFF;
    return (16'h1 << bytes) - 16'h1;
  endfunction

  function automatic logic [15:0] beat_keep(Packet packet, int beat);
    if (beat == packet.beats_sent - 1) return lanes(packet.last_keep);
    return 16'hFFFF;
  endfunction

  // Build a packet with its expected bursts, copies and outcome
  function automatic Packet make_packet(int length, int fault);
    Packet packet = new();
    int beams;
    int first_beam;
    packet.id = next_id++;
    packet.length = length;
    packet.beats_total = (length + 15) / 16;
    packet.beats_sent = packet.beats_total;
    packet.last_keep = length - 16 * (packet.beats_total - 1);
    packet.bad_burst = -1;
    packet.len_error = 1'b0;
    case (fault)
      1: begin
        // Short by one or more beats
        if (packet.beats_total > 1) begin
          packet.beats_sent = 1 + $urandom_range(packet.beats_total - 2);
          packet.last_keep = 16;
        end else begin
          packet.last_keep = (length > 1) ? length - 1 : 2;
        end
        packet.len_error = 1'b1;
      end
      2: begin
        // Long by one or more beats
        packet.beats_sent = packet.beats_total + 1 + $urandom_range(20);
        packet.last_keep = 1 + $urandom_range(15);
        packet.len_error = 1'b1;
      end
      3: begin
        // Right beat count, wrong bytes in the last beat
        packet.last_keep = (packet.last_keep == 16) ? 15 : packet.last_keep + 1;
        packet.len_error = 1'b1;
      end
      default: ;
    endcase
    packet.written = (packet.beats_sent < packet.beats_total) ? packet.beats_sent :
        packet.beats_total;
    packet.buffers = (packet.written + 15) / 16;
    if (fault == 4) packet.bad_burst = $urandom_range(packet.buffers - 1);

    // Copies in increasing beam order
    packet.klass = $urandom_range((1 << CLASS_W) - 1);
    packet.mask = '0;
    beams = ($urandom_range(99) < multicast_percent) ? 1 + $urandom_range((NUM_BEAMS < 4) ? NUM_BEAMS - 1 : 3) : 1;
    for (int index = 0; index < beams; index++) packet.mask[$urandom_range(NUM_BEAMS-1)] = 1'b1;
    packet.copies = 0;
    first_beam = -1;
    for (int beam = 0; beam < NUM_BEAMS; beam++) begin
      if (packet.mask[beam]) begin
        packet.copies++;
        packet.queues.push_back((beam << CLASS_W) | packet.klass);
        if (first_beam < 0) first_beam = beam;
      end
    end
    packet.owner = (first_beam << CLASS_W) | packet.klass;
    packet.color = $urandom_range(2);
    packet.record = -1;
    return packet;
  endfunction

  // Queue a packet and everything it should produce
  task automatic send_packet(Packet packet);
    for (int index = 0; index < packet.buffers; index++) begin
      Burst burst = new();
      int left = packet.beats_total - 16 * index;
      burst.packet = packet;
      burst.index = index;
      burst.beats = (left < 16) ? left : 16;
      burst.error = (index == packet.bad_burst);
      handout_expect.push_back(burst);
      aw_expect.push_back(burst);
      w_expect.push_back(burst);
      b_expect.push_back(burst);
    end
    send_queue.push_back(packet);
    packets_sent++;
  endtask

  function automatic int pick_length();
    int choice = $urandom_range(99);
    int special[7] = '{1, 64, 128, 129, 256, 257, 9216};
    if (choice < 30) return special[$urandom_range(6)];
    if (choice < 70) return 1 + $urandom_range(300);
    if (choice < 90) return 1 + $urandom_range(2000);
    return 1 + $urandom_range(MAX_PACKET - 1);
  endfunction

  function automatic int pick_fault();
    if (!pass(error_percent)) return 1 + $urandom_range(3);
    return 0;
  endfunction

  // Note the outcome once every response of a packet is back
  function automatic void resolve(Packet packet);
    packet.responses_done = 1'b1;
    packet.time_low = time_now;
    if (packet.len_error || packet.bad_burst >= 0 || packet.starved || records_gone) begin
      Chain chain = new();
      for (int copy = 0; copy < packet.copies; copy++) begin
        Release item = new();
        item.queue = packet.queues[copy];
        item.length = packet.length;
        item.copy = 1'b1;
        item.entry = 1'b1;
        item.free = (copy == packet.copies - 1);
        item.owner = packet.owner;
        release_expect.push_back(item);
      end
      chain.head = packet.bufs[0];
      chain.count = packet.buffers;
      chain.tail = packet.bufs[packet.buffers-1];
      chain.tail_valid = 1'b1;
      chain.packet = packet;
      chain_expect.push_back(chain);
      drops_expected += packet.copies;
      abandoned_packets++;
    end else begin
      visible_expect.push_back(packet);
    end
  endfunction

  // Expect a packet that waits for its record to be abandoned instead
  function automatic void expect_abandon(Packet packet);
    packet.starved = 1'b1;
    packet.responses_done = 1'b0;
    visible_expect.delete(visible_expect.size() - 1);
    resolve(packet);
  endfunction

  function automatic bit same_release(Release item, int queue, int length, bit copy, bit entry,
                                      bit free, int owner);
    return item.queue == queue && item.length == length && item.copy == copy &&
        item.entry == entry && item.free == free && item.owner == owner;
  endfunction

  function automatic void model_reset();
    send_queue.delete();
    current = null;
    current_beat = 0;
    handout_expect.delete();
    aw_expect.delete();
    w_expect.delete();
    w_beat = 0;
    b_expect.delete();
    b_due.delete();
    aw_done = 0;
    w_done = 0;
    b_scheduled = 0;
    outstanding = 0;
    pool.delete();
    for (int index = 0; index < TOTAL_BUFFERS; index++) pool.push_back(index);
    pool.shuffle();
    lw_expect_buffer.delete();
    lw_expect_next.delete();
    lw_expect_packet.delete();
    visible_expect.delete();
    copy_cursor = 0;
    release_expect.delete();
    chain_expect.delete();
    drops_expected = 0;
    drops_seen = 0;
    qd_events = 0;
    qd_taken = 0;
    record_owner.delete();
    rr_queue.delete();
    rr_expect.delete();
    rr_queue_first.delete();
    rr_expect_first.delete();
    dec_queue.delete();
    packets_sent = 0;
    packets_done = 0;
    leaked_buffers = 0;
  endfunction

  // Take a decrement and note what it must release
  function automatic void decrement_taken(Decrement item);
    Packet packet = item.packet;
    Release expect_release = new();
    packet.live--;

    // An uncorrectable record is left alone, and the copy's usage is still released
    // with the length that came with the decrement
    if (packet.upset == 2) begin
      expect_release.queue = item.queue;
      expect_release.length = packet.length;
      expect_release.copy = 1'b1;
      expect_release.entry = 1'b0;
      expect_release.free = 1'b0;
      expect_release.owner = item.queue;
      release_expect.push_back(expect_release);
      if (packet.live == 0) begin
        leaked_buffers += packet.buffers;
        packets_done++;
      end
      return;
    end

    if (item.poison) begin
      packet.poisoned = 1'b1;
      rr_queue.push_back(packet);
      rr_queue_first.push_back(1'b0);
    end
    expect_release.queue = item.queue;
    expect_release.length = packet.length;
    expect_release.copy = 1'b1;
    expect_release.entry = 1'b0;
    expect_release.free = (packet.live == 0) && !packet.poisoned;
    expect_release.owner = packet.owner;
    release_expect.push_back(expect_release);
    if (packet.live == 0) begin
      if (packet.poisoned) begin
        leaked_buffers += packet.buffers;
      end else begin
        Chain chain = new();
        chain.head = packet.bufs[0];
        chain.count = packet.buffers;
        chain.tail = item.tail_valid ? packet.bufs[packet.buffers-1] : 0;
        chain.tail_valid = item.tail_valid;
        chain.packet = packet;
        chain_expect.push_back(chain);
        record_owner.delete(packet.record);
      end
      packets_done++;
    end
  endfunction

  // Drive every channel and check every output at each edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      fail("watchdog expired");
      $display("TEST FAILED");
      $finish;
    end
    if ($urandom_range(6) == 0) time_now <= time_now + 1'b1;

    if (!rst_n || dp_rst) begin
      pk_valid     <= 1'b0;
      ab_valid     <= 1'b0;
      lw_ready     <= 1'b0;
      cr_ready     <= 1'b0;
      awready      <= 1'b0;
      wready       <= 1'b0;
      bvalid       <= 1'b0;
      eq_ready     <= 1'b0;
      rl_ready     <= 1'b0;
      rr_req_valid <= 1'b0;
      dd_valid     <= 1'b0;
      qd_valid     <= 1'b0;
    end else begin
      // Packet source
      if (pk_valid && pk_ready) begin
        if (current_beat == 0) last_start = cycle;
        current_beat++;
        if (current_beat == current.beats_sent) begin
          current = null;
          current_beat = 0;
        end
      end
      if (current == null && send_queue.size() != 0) current = send_queue.pop_front();
      if (current != null && (!pk_valid || pk_ready) && pass(source_gap) &&
          (current_beat != 0 || cycle + 1 - last_start >= start_spacing)) begin
        pk_valid     <= 1'b1;
        pk_first     <= (current_beat == 0);
        pk_last      <= (current_beat == current.beats_sent - 1);
        pk_data      <= beat_data(current.id, current_beat);
        pk_keep      <= beat_keep(current, current_beat);
        pk_len_error <= current.len_error && (current_beat == current.beats_sent - 1);
        pk_class     <= current.klass;
        pk_copy_mask <= current.mask;
        pk_copies    <= current.copies;
        pk_owner     <= current.owner;
        pk_length    <= current.length;
        pk_color     <= current.color;
      end else if (pk_valid && pk_ready) begin
        pk_valid <= 1'b0;
      end

      if (dp_stop && pk_valid && pk_ready && pk_first) fail("packet taken during stop");

      // Buffer supply
      if (ab_valid && ab_ready) begin
        Burst burst;
        if (handout_expect.size() == 0) begin
          fail("buffer taken with no burst expected");
        end else begin
          burst = handout_expect.pop_front();
          if (burst.index != burst.packet.bufs.size()) fail("buffer taken out of order");
          if (burst.index != 0) begin
            lw_expect_buffer.push_back(burst.packet.bufs[burst.index-1]);
            lw_expect_next.push_back(ab_buffer);
            lw_expect_packet.push_back(burst.packet);
          end
          burst.packet.bufs.push_back(ab_buffer);
        end
        void'(pool.pop_front());
        if (buffer_budget > 0) buffer_budget--;
      end
      if ((!ab_valid || ab_ready) && pool.size() > 0 && buffer_budget != 0 && pass(buffer_gap))
      begin
        ab_valid  <= 1'b1;
        ab_buffer <= pool[0];
      end else if (ab_valid && ab_ready) begin
        ab_valid <= 1'b0;
      end

      // Link writes
      if (lw_valid && lw_ready) begin
        if (lw_expect_buffer.size() == 0) begin
          fail("unexpected link write");
        end else begin
          automatic int buffer = lw_expect_buffer.pop_front();
          automatic int next = lw_expect_next.pop_front();
          automatic Packet packet = lw_expect_packet.pop_front();
          packet.links++;
          if (lw_buffer != buffer || lw_next != next) begin
            fail($sformatf("link write %0d->%0d, expected %0d->%0d", lw_buffer, lw_next, buffer,
                           next));
          end
        end
      end
      lw_ready <= pass(sink_gap);

      // Write addresses
      if (awvalid && awready) begin
        if (aw_expect.size() == 0) begin
          fail("unexpected write address");
        end else begin
          automatic Burst burst = aw_expect.pop_front();
          logic [31:0] address;
          address = {BASE, 23'd0} | (burst.packet.bufs[burst.index] << 8);
          if (awaddr !== address || awlen !== burst.beats - 1 || awsize !== 3'd4 ||
              awburst !== 2'b01 || awid !== 4'd0) begin
            fail($sformatf("packet %0d burst %0d: AW addr %h len %0d, expected %h len %0d",
                           burst.packet.id, burst.index, awaddr, awlen, address, burst.beats - 1));
          end
        end
        aw_done++;
        outstanding++;
        if (outstanding > max_outstanding) max_outstanding = outstanding;
        if (outstanding > MAX_OUTSTANDING) fail("more than 32 writes outstanding");
      end
      awready <= pass(aw_gap);

      // Write data
      if (wvalid && wready) begin
        if (w_expect.size() == 0) begin
          fail("unexpected write beat");
        end else begin
          automatic Burst burst = w_expect[0];
          automatic int beat = 16 * burst.index + w_beat;
          logic [127:0] data;
          logic [15:0] strobe;
          if (beat < burst.packet.written) begin
            data   = beat_data(burst.packet.id, beat);
            strobe = beat_keep(burst.packet, beat);
          end else begin
            data   = wdata;
            strobe = 16'h0000;
          end
          if (wstrb !== strobe || wlast !== (w_beat == burst.beats - 1) ||
              (strobe != 0 && wdata !== data)) begin
            fail($sformatf("packet %0d burst %0d beat %0d: strobe %h last %b, expected %h %b",
                           burst.packet.id, burst.index, w_beat, wstrb, wlast, strobe,
                           w_beat == burst.beats - 1));
          end
          w_beat++;
          if (w_beat == burst.beats) begin
            void'(w_expect.pop_front());
            w_beat = 0;
            w_done++;
          end
        end
      end
      wready <= pass(w_gap);

      // Write responses, in order, after address and data
      while (b_scheduled < aw_done && b_scheduled < w_done) begin
        automatic int due = cycle + b_latency_min + $urandom_range(b_latency_max - b_latency_min);
        if (b_due.size() != 0 && due <= b_due[b_due.size()-1]) due = b_due[b_due.size()-1] + 1;
        b_due.push_back(due);
        b_scheduled++;
      end
      if (bvalid && bready) begin
        automatic Burst burst = b_expect.pop_front();
        void'(b_due.pop_front());
        outstanding--;
        if (burst.index == burst.packet.buffers - 1) resolve(burst.packet);
      end
      if ((!bvalid || bready) && b_due.size() > 0) begin
        if (b_due[0] <= cycle) begin
          bvalid <= 1'b1;
          bresp  <= b_expect[0].error ? 2'b10 : 2'b00;
        end else begin
          bvalid <= 1'b0;
        end
      end else if (bvalid && bready) begin
        bvalid <= 1'b0;
      end

      // Enqueue commands
      if (eq_valid && eq_ready) begin
        if (visible_expect.size() == 0) begin
          fail("enqueue command with no packet visible");
        end else begin
          automatic Packet packet = visible_expect[0];
          if (!packet.responses_done) fail("enqueue before the last write response");
          if (packet.links != packet.buffers - 1) fail("enqueue before every link is written");
          if (eq_queue != packet.queues[copy_cursor] || eq_length != packet.length) begin
            fail($sformatf("packet %0d copy %0d: enqueue queue %0d length %0d, expected %0d %0d",
                           packet.id, copy_cursor, eq_queue, eq_length,
                           packet.queues[copy_cursor], packet.length));
          end
          if (copy_cursor == 0) begin
            if (record_owner.exists(eq_record)) begin
              fail($sformatf("record %0d handed out while in use", eq_record));
            end
            packet.record = eq_record;
            packet.enqueued = time_now;
            packet.live = packet.copies;
            record_owner[eq_record] = packet;
            rr_queue.push_back(packet);
            rr_queue_first.push_back(1'b1);
            if (upset_next != 0) begin
              corrupt_record(eq_record, upset_next);
              packet.upset = upset_next;
              upset_next = 0;
              upsets_done++;
            end
          end else if (eq_record != packet.record) begin
            fail("copies of one packet name different records");
          end
          copy_cursor++;
          eq_count++;
          if (copy_cursor == packet.copies) begin
            void'(visible_expect.pop_front());
            copy_cursor = 0;
            ok_packets++;
          end
        end
      end
      eq_ready <= pass(sink_gap) && !enqueue_stopped;

      // Releases
      if (rl_valid && rl_ready) begin
        automatic int found = -1;
        for (int index = 0; index < release_expect.size() && found < 0; index++) begin
          if (same_release(release_expect[index], rl_queue, rl_length, rl_copy, rl_entry,
                           rl_free, rl_owner)) begin
            found = index;
          end
        end
        if (found < 0) begin
          fail($sformatf("unexpected release queue %0d length %0d copy %b entry %b free %b",
                         rl_queue, rl_length, rl_copy, rl_entry, rl_free));
        end else begin
          release_expect.delete(found);
        end
      end
      rl_ready <= pass(sink_gap);

      // Drops of abandoned copies and of copies that qman dropped
      if (ev_valid) begin
        if (ev_kind != `MTM_EV_DROP) fail("event is not a drop");
        if (ev_reason == `MTM_DROP_ERROR) drops_seen++;
        else if (ev_reason == `MTM_DROP_FLUSH) qd_events++;
        else fail("drop reason is neither error nor flush");
      end

      // Chain returns
      if (cr_valid && cr_ready) begin
        automatic int found = -1;
        for (int index = 0; index < chain_expect.size() && found < 0; index++) begin
          if (chain_expect[index].head == cr_head) found = index;
        end
        if (found < 0) begin
          fail($sformatf("unexpected chain return at buffer %0d", cr_head));
        end else begin
          automatic Chain chain = chain_expect[found];
          if (cr_count != chain.count || cr_tail_valid != chain.tail_valid ||
              (chain.tail_valid && cr_tail != chain.tail)) begin
            fail($sformatf("chain %0d: count %0d tail %0d/%b, expected %0d %0d/%b", cr_head,
                           cr_count, cr_tail, cr_tail_valid, chain.count, chain.tail,
                           chain.tail_valid));
          end
          if (chain.packet.links != chain.packet.buffers - 1) fail("chain returned before links");
          foreach (chain.packet.bufs[index]) pool.push_back(chain.packet.bufs[index]);
          chain_expect.delete(found);
          if (chain.packet.record < 0) packets_done++;
        end
      end
      cr_ready <= pass(sink_gap);

      // Record reads
      if (rr_req_valid && rr_req_ready) begin
        rr_expect.push_back(rr_queue.pop_front());
        rr_expect_first.push_back(rr_queue_first.pop_front());
      end
      if ((!rr_req_valid || rr_req_ready) && rr_queue.size() > 0 && pass(sink_gap)) begin
        rr_req_valid  <= 1'b1;
        rr_req_record <= rr_queue[0].record;
      end else if (rr_req_valid && rr_req_ready) begin
        rr_req_valid <= 1'b0;
      end
      if (rr_rsp_valid) begin
        if (rr_expect.size() == 0) begin
          fail("record answer without a request");
        end else begin
          automatic Packet packet = rr_expect.pop_front();
          automatic bit first = rr_expect_first.pop_front();
          automatic int age = (packet.enqueued - packet.time_low) & 10'h3FF;
          automatic int offset = (rr_rsp_time - packet.time_low) & 10'h3FF;
          automatic bit bad = (packet.upset == 2) || packet.poisoned;
          if (rr_rsp_error !== bad) begin
            fail($sformatf("record of packet %0d: error %b, expected %b", packet.id,
                           rr_rsp_error, bad));
          end else if (packet.upset != 2 &&
                       (rr_rsp_head != packet.bufs[0] || rr_rsp_length != packet.length ||
                        rr_rsp_color != packet.color || rr_rsp_aged || offset > age)) begin
            fail($sformatf("record of packet %0d: head %0d length %0d time %0d color %0d %b",
                           packet.id, rr_rsp_head, rr_rsp_length, rr_rsp_time, rr_rsp_color,
                           rr_rsp_aged));
          end

          // Schedule one decrement per copy
          for (int copy = 0; copy < packet.copies && first; copy++) begin
            automatic Decrement item = new();
            item.packet = packet;
            item.queue = packet.queues[copy];
            item.via_dd = $urandom_range(1);
            item.poison = item.via_dd && (TOTAL_RECORDS >= 64) && ($urandom_range(49) == 0);
            item.tail_valid = item.via_dd && $urandom_range(1);
            item.due = cycle + $urandom_range(decrement_delay);
            dec_queue.push_back(item);
          end
        end
      end

      // Decrements through both ports
      if (dd_valid && dd_ready) decrement_taken(dec_queue_take(1'b1));
      if (qd_valid && qd_ready) begin
        decrement_taken(dec_queue_take(1'b0));
        qd_taken++;
      end
      if (!dd_valid || dd_ready) begin
        automatic Decrement item = dec_queue_peek(1'b1, dd_valid && dd_ready);
        if (item != null && !hold_decrements && pass(sink_gap)) begin
          dd_valid      <= 1'b1;
          dd_record     <= item.packet.record;
          dd_queue      <= item.queue;
          dd_length     <= item.packet.length;
          dd_tail       <= item.tail_valid ? item.packet.bufs[item.packet.buffers-1] : '0;
          dd_tail_valid <= item.tail_valid;
          dd_poison     <= item.poison;
          item.due      = -1;
        end else begin
          dd_valid <= 1'b0;
        end
      end
      if (!qd_valid || qd_ready) begin
        automatic Decrement item = dec_queue_peek(1'b0, qd_valid && qd_ready);
        if (item != null && !hold_decrements && pass(sink_gap)) begin
          qd_valid  <= 1'b1;
          qd_record <= item.packet.record;
          qd_queue  <= item.queue;
          qd_length <= item.packet.length;
          item.due  = -1;
        end else begin
          qd_valid <= 1'b0;
        end
      end
    end
  end

  // A decrement is driven once its due cycle has passed, and leaves the queue when taken
  function automatic Decrement dec_queue_peek(bit via_dd, bit taken_now);
    for (int index = 0; index < dec_queue.size(); index++) begin
      if (dec_queue[index].via_dd == via_dd && dec_queue[index].due >= 0 &&
          dec_queue[index].due <= cycle) begin
        return dec_queue[index];
      end
    end
    return null;
  endfunction

  function automatic Decrement dec_queue_take(bit via_dd);
    for (int index = 0; index < dec_queue.size(); index++) begin
      if (dec_queue[index].via_dd == via_dd && dec_queue[index].due < 0) begin
        Decrement item = dec_queue[index];
        dec_queue.delete(index);
        return item;
      end
    end
    fail("decrement taken that was never driven");
    return null;
  endfunction

  // Flip one or two bits of a record word in the RAM model
  function automatic void corrupt_record(int record, int flips);
    int first = $urandom_range(63);
    int second = (first + 1 + $urandom_range(62)) % 64;
    dut.u_records.u_record_ram.g_flops.mem[record][first] =
        ~dut.u_records.u_record_ram.g_flops.mem[record][first];
    if (flips > 1) begin
      dut.u_records.u_record_ram.g_flops.mem[record][second] =
          ~dut.u_records.u_record_ram.g_flops.mem[record][second];
    end
  endfunction

  task automatic step(int cycles = 1);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic wait_drained(string where, int limit = 400000);
    int start = cycle;
    while ((send_queue.size() != 0 || current != null || b_expect.size() != 0 ||
            visible_expect.size() != 0 || rr_queue.size() != 0 || rr_expect.size() != 0 ||
            dec_queue.size() != 0 || release_expect.size() != 0 || chain_expect.size() != 0) &&
           cycle - start < limit) begin
      step();
    end
    step(20);
    if (send_queue.size() != 0 || current != null || b_expect.size() != 0 ||
        visible_expect.size() != 0 || rr_expect.size() != 0 || dec_queue.size() != 0 ||
        release_expect.size() != 0 || chain_expect.size() != 0) begin
      fail($sformatf("%s: not drained (%0d bursts, %0d visible, %0d decrements, %0d releases, %0d chains)",
                     where, b_expect.size(), visible_expect.size(), dec_queue.size(),
                     release_expect.size(), chain_expect.size()));
    end
    if (!idle) fail($sformatf("%s: idle low after the traffic drained", where));
    if (dut.ev_slots_reg + ev_free + event_held != 16) begin
      fail($sformatf("%s: %0d event slots free and %0d events held, of 16", where,
                     dut.ev_slots_reg + ev_free, event_held));
    end
    if (drops_seen != drops_expected) begin
      fail($sformatf("%s: %0d drops, expected %0d", where, drops_seen, drops_expected));
    end
    if (qd_events != qd_taken) begin
      fail($sformatf("%s: %0d drop events for %0d decrements from qman", where, qd_events,
                     qd_taken));
    end
    if (pool.size() + leaked_buffers != TOTAL_BUFFERS) begin
      fail($sformatf("%s: %0d buffers back and %0d poisoned of %0d", where, pool.size(),
                     leaked_buffers, TOTAL_BUFFERS));
    end
    $display("[%0d] %s: drained, %0d enqueued, %0d abandoned, %0d drops, %0d buffers back",
             cycle, where, ok_packets, abandoned_packets, drops_seen, pool.size());
    $display("[%0d] %s: %0d qman drops counted, event slots held at most %0d of 16", cycle, where,
             qd_events, event_peak);
  endtask

  task automatic random_packets(int count);
    for (int index = 0; index < count; index++) begin
      int fault = pick_fault();
      Packet packet = make_packet(pick_length(), fault);
      if (fault == 0 && $urandom_range(99) < 4) begin
        packet.bad_burst = $urandom_range(packet.buffers - 1);
      end
      send_packet(packet);
      while (send_queue.size() > 4) step();
    end
  endtask

  task automatic reset_block(bit datapath);
    epoch++;
    if (datapath) begin
      dp_rst <= 1'b1;
      step();
      dp_rst <= 1'b0;
    end else begin
      rst_n <= 1'b0;
      step(3);
      rst_n <= 1'b1;
    end
    model_reset();
    step();
    if (init_done) fail("init_done high right after reset");
    while (!init_done) step();
    $display("[%0d] init done after %s reset", cycle, datapath ? "datapath" : "full");
  endtask

  initial begin
    int start_cycle;
    int beats;
    int idle_w;
    bit w_started;

    rst_n = 1'b0;
    dp_rst = 1'b0;
    dp_stop = 1'b0;
    time_now = 10'd0;
    pk_valid = 1'b0;
    ab_valid = 1'b0;
    bvalid = 1'b0;
    rr_req_valid = 1'b0;
    dd_valid = 1'b0;
    qd_valid = 1'b0;
    model_reset();
    $display("enqueue test, %0d records, %0d buffers, %0d beams", TOTAL_RECORDS, TOTAL_BUFFERS,
             NUM_BEAMS);
    step(4);
    rst_n <= 1'b1;
    step();
    while (!init_done) step();
    $display("[%0d] init done", cycle);

    // Special lengths without faults
    begin
      automatic int lengths[13] = '{1, 15, 16, 17, 64, 128, 129, 255, 256, 257, 4096, 9215, 9216};
      for (int index = 0; index < 13; index++) send_packet(make_packet(lengths[index], 0));
    end
    wait_drained("special lengths");

    // Every fault kind on the special lengths
    for (int fault = 1; fault <= 4; fault++) begin
      automatic int lengths[7] = '{1, 64, 129, 256, 257, 600, 9216};
      for (int index = 0; index < 7; index++) send_packet(make_packet(lengths[index], fault));
    end
    wait_drained("faults");

    // Random traffic with backpressure everywhere
    random_packets(PACKETS);
    wait_drained("random traffic");

    // Record exhaustion, decrements held back
    decrement_delay = 3000;
    random_packets(PACKETS / 3);
    decrement_delay = 200;
    wait_drained("long-lived records");

    // Upsets in record words: corrected, or left alone and reported
    // Each uncorrectable record stays in use, so a small record RAM gets none
    for (int index = 0; index < ((TOTAL_RECORDS >= 64) ? 20 : 0); index++) begin
      upset_next = 1 + (index % 2);
      send_packet(make_packet(pick_length(), 0));
      while (upset_next != 0) step();
    end
    wait_drained("record upsets");
    $display("[%0d] %0d record upsets injected", cycle, upsets_done);

    // Full outstanding window with slow responses
    source_gap = 0;
    aw_gap = 0;
    w_gap = 0;
    sink_gap = 0;
    buffer_gap = 0;
    b_latency_min = 300;
    b_latency_max = 300;
    max_outstanding = 0;
    for (int index = 0; index < 200; index++) send_packet(make_packet(64, 0));
    wait_drained("slow responses");
    b_latency_min = 1000;
    b_latency_max = 1000;
    for (int index = 0; index < 6; index++) send_packet(make_packet(9216, 0));
    wait_drained("slow responses to long packets");
    if (max_outstanding != MAX_OUTSTANDING) begin
      fail($sformatf("%0d writes outstanding at most, expected %0d", max_outstanding,
                     MAX_OUTSTANDING));
    end
    $display("[%0d] %0d writes outstanding at most", cycle, max_outstanding);

    // 16 Mpps of unicast 64-byte packets, each read once and decremented
    multicast_percent = 0;
    b_latency_min = 20;
    b_latency_max = 20;
    decrement_delay = 0;
    start_spacing = 6;
    start_cycle = cycle;
    for (int index = 0; index < 1000; index++) begin
      send_packet(make_packet(64, 0));
      while (send_queue.size() > 4) step();
    end
    while (current != null || send_queue.size() != 0) step();
    beats = cycle - start_cycle;
    wait_drained("64-byte rate");
    $display("[%0d] 1000 packets of 64 bytes taken in %0d cycles", cycle, beats);
    if (beats > 6 * 1000 + 60) fail("64-byte packets slower than one per 6 cycles");

    // Back-to-back 129-byte packets leave no idle write cycle
    start_spacing = 0;
    for (int index = 0; index < 300; index++) begin
      automatic Packet packet = make_packet(129, 0);
      send_packet(packet);
    end
    idle_w = 0;
    w_started = 1'b0;
    while (current != null || send_queue.size() != 0) begin
      step();
      if (wvalid) w_started = 1'b1;
      else if (w_started) idle_w++;
    end
    wait_drained("129-byte line rate");
    $display("[%0d] back-to-back 129-byte packets: %0d idle write cycles", cycle, idle_w);
    if (idle_w != 0) fail("idle write cycles between back-to-back packets");

    // Stop, drain and soft reset in mid-traffic
    multicast_percent = 25;
    source_gap = 20;
    aw_gap = 20;
    w_gap = 20;
    sink_gap = 20;
    buffer_gap = 5;
    b_latency_min = 1;
    b_latency_max = 40;
    decrement_delay = 200;
    fork
      random_packets(200);
      begin
        step(2000);
        dp_stop <= 1'b1;
        step(2);
        while (current != null && current_beat != 0) step();
        begin
          automatic int stop_start = cycle;
          while (!idle && cycle - stop_start < 20000) step();
        end
        if (!idle) fail("idle never rose during stop");
        reset_block(1'b1);
        dp_stop <= 1'b0;
      end
    join
    random_packets(200);
    wait_drained("after soft reset");

    // Full reset in mid-traffic
    fork
      random_packets(200);
      begin
        step(3000);
        reset_block(1'b0);
      end
    join
    random_packets(200);
    wait_drained("after full reset");

    // Buffer supply stops after three buffers of a long packet, then the datapath stops.
    // The packet must be abandoned with its chain of three, and idle must rise in time.
    begin
      automatic Packet packet = make_packet(MAX_PACKET, 0);
      automatic int stop_cycle;
      source_gap = 0;
      packet.starved = 1'b1;
      packet.written = 48;
      packet.buffers = 3;
      buffer_budget = 3;
      abandoned_packets = 0;
      send_packet(packet);
      while (current_beat < 48 && cycle < WATCHDOG) step();
      step(200);
      if (current_beat != 48) fail($sformatf("%0d beats taken without a buffer", current_beat - 48));
      if (idle) fail("idle high while a packet waits for a buffer");
      dp_stop <= 1'b1;
      stop_cycle = cycle;
      step();
      while (!idle && cycle - stop_cycle < STOP_BOUND) step();
      if (!idle) fail($sformatf("idle low %0d cycles after the stop with no buffer", STOP_BOUND));
      step(4);
      if (current != null || chain_expect.size() != 0 || release_expect.size() != 0 ||
          drops_seen != drops_expected || abandoned_packets != 1) begin
        fail($sformatf("starved packet: %0d chains, %0d releases, %0d of %0d drops left",
                       chain_expect.size(), release_expect.size(), drops_seen, drops_expected));
      end
      $display("[%0d] buffer supply stopped: idle %0d cycles after the stop, %0d copies dropped",
               cycle, cycle - stop_cycle, packet.copies);
      reset_block(1'b1);
      dp_stop <= 1'b0;
      buffer_budget = -1;
      source_gap = 20;
      random_packets(50);
      wait_drained("after buffer starvation");
    end

    // Every record stays in use, then the datapath stops. The packets that wait for a
    // record must be abandoned, and idle must rise in time.
    if (TOTAL_RECORDS <= 256) begin
      automatic int stop_cycle;
      automatic int quiet = 0;
      automatic int waiting;
      hold_decrements = 1'b1;
      for (int index = 0; index < TOTAL_RECORDS + 4; index++) send_packet(make_packet(64, 0));
      while (quiet < 500 && cycle < WATCHDOG) begin
        step();
        quiet = (eq_valid || copy_cursor != 0 || visible_expect.size() == 0) ? 0 : quiet + 1;
      end
      waiting = visible_expect.size();
      abandoned_packets = 0;
      dp_stop <= 1'b1;
      stop_cycle = cycle;
      records_gone = 1'b1;
      while (visible_expect.size() != 0) expect_abandon(visible_expect[visible_expect.size()-1]);
      step();
      while (current != null && current_beat != 0) step();
      while (!idle && cycle - stop_cycle < STOP_BOUND) step();
      if (!idle) fail($sformatf("idle low %0d cycles after the stop with no record", STOP_BOUND));
      step(4);
      if (chain_expect.size() != 0 || release_expect.size() != 0 ||
          drops_seen != drops_expected) begin
        fail($sformatf("record starvation: %0d chains, %0d releases, %0d of %0d drops left",
                       chain_expect.size(), release_expect.size(), drops_seen, drops_expected));
      end
      $display("[%0d] records used up: %0d packets waited, %0d abandoned, idle %0d cycles after the stop",
               cycle, waiting, abandoned_packets, cycle - stop_cycle);
      if (waiting == 0) fail("no packet waited for a record");
      reset_block(1'b1);
      dp_stop <= 1'b0;
      records_gone = 1'b0;
      hold_decrements = 1'b0;
      random_packets(50);
      wait_drained("after record starvation");
    end

    // qman takes no enqueue command, then the datapath stops. idle must rise once the
    // command has waited 256 cycles and every write has finished, and not before.
    begin
      automatic int stop_cycle;
      automatic int start = cycle;
      enqueue_stopped = 1'b1;
      for (int index = 0; index < 8; index++) send_packet(make_packet(pick_length(), 0));
      while ((current != null || send_queue.size() != 0 || b_expect.size() != 0 || !eq_valid) &&
             cycle - start < 100000) begin
        step();
      end
      step(100);
      if (idle) fail("idle high while an enqueue command waits");
      dp_stop <= 1'b1;
      stop_cycle = cycle;
      step();
      while (!idle && cycle - stop_cycle < STOP_BOUND) step();
      if (!idle) fail($sformatf("idle low %0d cycles after the stop with no entry", STOP_BOUND));
      if (cycle - stop_cycle < 256) fail("idle rose before the enqueue command had waited");
      $display("[%0d] enqueue commands refused: idle %0d cycles after the stop, %0d packets left",
               cycle, cycle - stop_cycle, visible_expect.size());
      reset_block(1'b1);
      dp_stop <= 1'b0;
      enqueue_stopped = 1'b0;
      random_packets(50);
      wait_drained("after enqueue stall");
    end

    if (fatal) fail("fatal raised");

    // An upset in a free-list word of a small record RAM is fatal
    if (TOTAL_RECORDS >= 32 && TOTAL_RECORDS <= 256) begin
      reset_block(1'b0);
      corrupt_record(TOTAL_RECORDS - 3, 2);
      hold_decrements = 1'b1;
      for (int index = 0; index < TOTAL_RECORDS; index++) send_packet(make_packet(64, 0));
      begin
        automatic int start = cycle;
        while (!fatal && cycle - start < 50 * TOTAL_RECORDS) step();
      end
      if (!fatal) fail("no fatal after a bad free-list word");
      if (record_owner.exists(TOTAL_RECORDS - 2) || record_owner.exists(TOTAL_RECORDS - 1)) begin
        fail("a record behind the bad free-list word was handed out");
      end
      $display("[%0d] fatal after %0d records", cycle, record_owner.num());
      reset_block(1'b0);
      hold_decrements = 1'b0;
      random_packets(50);
      wait_drained("after fatal");
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
