// Intake unit test

`include "mtm_defs.vh"

module mtm_intake_tb;

  parameter QUEUE_W = `MTM_QUEUE_W;
  parameter BEAM_W = `MTM_BEAM_W;
  parameter GROUP_W = `MTM_GROUP_W;
  parameter RANDOM_PACKETS = 3000;

  localparam CLASS_W = QUEUE_W - BEAM_W;
  localparam DATA_W = `MTM_DATA_W;
  localparam KEEP_W = `MTM_KEEP_W;
  localparam LEN_W = `MTM_LEN_W;
  localparam MAX_PKT = `MTM_MAX_PKT;
  localparam START_SPACING = 6;
  localparam BEAT_LATENCY = 4;
  localparam WATCHDOG_CYCLES = 3000000;

  // Packet kinds
  localparam KIND_GOOD = 0;
  localparam KIND_LEN_ZERO = 1;
  localparam KIND_LEN_BIG = 2;
  localparam KIND_COLOR = 3;
  localparam KIND_BEAM = 4;
  localparam KIND_MCAST = 5;
  localparam KIND_KEEP_ZERO = 6;
  localparam KIND_KEEP_GAP = 7;
  localparam KIND_KEEP_PARTIAL = 8;
  localparam KIND_RANGE = 9;
  localparam KIND_SHORT = 10;
  localparam KIND_LONG = 11;
  localparam KIND_LAST_KEEP = 12;
  localparam KIND_MIDDLE_KEEP = 13;
  localparam KIND_LAST_GAP = 14;
  localparam KINDS = 15;

  reg clk = 1'b0;
  always #5 clk = ~clk;

  reg rst_n = 1'b0;
  reg dp_rst = 1'b0;
  reg accept_enable = 1'b0;

  reg s_axis_tvalid = 1'b0;
  wire s_axis_tready;
  reg [DATA_W-1:0] s_axis_tdata = '0;
  reg [KEEP_W-1:0] s_axis_tkeep = '0;
  reg s_axis_tlast = 1'b0;
  reg [`MTM_TUSER_IN_W-1:0] s_axis_tuser = '0;

  wire hdr_valid;
  reg hdr_ready = 1'b1;
  wire [QUEUE_W-1:0] hdr_queue;
  wire [BEAM_W-1:0] hdr_beam;
  wire hdr_mcast;
  wire [GROUP_W-1:0] hdr_group;
  wire [1:0] hdr_color;
  wire [LEN_W-1:0] hdr_length;
  wire hdr_policed;
  wire [3:0] hdr_ip_version;
  wire [1:0] hdr_ecn;

  wire ib_valid;
  reg ib_ready = 1'b1;
  wire [DATA_W-1:0] ib_data;
  wire [KEEP_W-1:0] ib_keep;
  wire ib_last;
  wire ib_len_error;
  wire meta_error;

  mtm_intake #(
      .QUEUE_W(QUEUE_W),
      .BEAM_W (BEAM_W),
      .GROUP_W(GROUP_W)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .dp_rst        (dp_rst),
      .accept_enable (accept_enable),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready),
      .s_axis_tdata  (s_axis_tdata),
      .s_axis_tkeep  (s_axis_tkeep),
      .s_axis_tlast  (s_axis_tlast),
      .s_axis_tuser  (s_axis_tuser),
      .hdr_valid     (hdr_valid),
      .hdr_ready     (hdr_ready),
      .hdr_queue     (hdr_queue),
      .hdr_beam      (hdr_beam),
      .hdr_mcast     (hdr_mcast),
      .hdr_group     (hdr_group),
      .hdr_color     (hdr_color),
      .hdr_length    (hdr_length),
      .hdr_policed   (hdr_policed),
      .hdr_ip_version(hdr_ip_version),
      .hdr_ecn       (hdr_ecn),
      .ib_valid      (ib_valid),
      .ib_ready      (ib_ready),
      .ib_data       (ib_data),
      .ib_keep       (ib_keep),
      .ib_last       (ib_last),
      .ib_len_error  (ib_len_error),
      .meta_error    (meta_error)
  );

  // Shared test state
  integer errors = 0;
  integer cycle = 0;
  integer phase = 0;
  integer source_abort = 0;
  bit source_taken = 0;
  integer valid_gap_percent = 20;
  integer ib_ready_percent = 80;
  integer hdr_ready_percent = 80;
  integer kind_sent[KINDS];

  task automatic fail(input string message);
    begin
      $error("cycle %0d: %s", cycle, message);
      errors = errors + 1;
    end
  endtask

  // Packet under construction
  reg [DATA_W-1:0] packet_data[$];
  reg [KEEP_W-1:0] packet_keep[$];
  reg [`MTM_TUSER_IN_W-1:0] packet_tuser;

  function automatic [KEEP_W-1:0] lanes(input integer count);
    lanes = (count >= KEEP_W) ? {KEEP_W{1'b1}} : ((1 << count) - 1);
  endfunction

  function automatic integer random_length();
    integer pick;
    begin
      pick = $urandom_range(0, 99);
      if (pick < 40) random_length = $urandom_range(1, 64);
      else if (pick < 70) random_length = $urandom_range(65, 512);
      else if (pick < 92) random_length = $urandom_range(513, 2048);
      else random_length = $urandom_range(2049, MAX_PKT);
    end
  endfunction

  // Fill a packet of the given kind and length
  task automatic build_packet(input integer kind, input integer length);
    integer bytes;
    integer beats;
    integer index;
    integer queue;
    integer beam;
    integer color;
    reg [DATA_W-1:0] word;
    begin
      packet_data.delete();
      packet_keep.delete();
      bytes = length;
      if (kind == KIND_SHORT) bytes = (length > 16) ? length - $urandom_range(1, 16) : 0;
      if (kind == KIND_LONG) bytes = length + $urandom_range(1, 40);
      if (kind == KIND_LEN_ZERO) bytes = $urandom_range(1, 20);
      if (kind == KIND_LEN_BIG) bytes = $urandom_range(1, 40);
      if (bytes == 0) bytes = 1;
      beats = (bytes + 15) / 16;
      for (index = 0; index < beats; index = index + 1) begin
        word = {$urandom, $urandom, $urandom, $urandom};
        if (index == 0) begin
          word[7:4] = ($urandom_range(0, 3) == 0) ?
              4'd6 : ($urandom_range(0, 5) == 0 ? 4'd5 : 4'd4);
        end
        packet_data.push_back(word);
        packet_keep.push_back((index == beats - 1) ? lanes(bytes - 16 * index) : {KEEP_W{1'b1}});
      end

      // Spoil the beat that the kind names
      case (kind)
        KIND_LAST_KEEP: begin
          if (packet_keep[beats-1] == {KEEP_W{1'b1}}) packet_keep[beats-1] = lanes(15);
          else packet_keep[beats-1] = {packet_keep[beats-1], 1'b1};
        end
        KIND_KEEP_ZERO: packet_keep[0] = '0;
        KIND_KEEP_GAP: packet_keep[0] = 16'h00f5;
        KIND_KEEP_PARTIAL: packet_keep[0] = lanes(8);
        KIND_MIDDLE_KEEP: packet_keep[beats/2] = lanes($urandom_range(1, 15));
        KIND_LAST_GAP: packet_keep[beats-1] = 16'h8001;
        default: ;
      endcase
      if (kind == KIND_KEEP_ZERO || kind == KIND_KEEP_GAP) begin
        while (packet_data.size() > 1) begin
          void'(packet_data.pop_back());
          void'(packet_keep.pop_back());
        end
      end

      // Fill TUSER
      queue = $urandom_range(0, (1 << QUEUE_W) - 1);
      beam  = queue >> CLASS_W;
      color = $urandom_range(0, 2);
      if (kind == KIND_BEAM) beam = (beam + $urandom_range(1, (1 << BEAM_W) - 1)) % (1 << BEAM_W);
      if (kind == KIND_COLOR) color = 3;
      if (kind == KIND_MCAST) beam = $urandom_range(0, (1 << BEAM_W) - 1);
      if (kind == KIND_RANGE) begin
        if (QUEUE_W < 8 && $urandom_range(0, 1) == 0)
          queue = queue | (1 << $urandom_range(QUEUE_W, 7));
        else if (BEAM_W < 5) beam = beam | (1 << $urandom_range(BEAM_W, 4));
        else beam = (beam + 1) % 32;
      end
      packet_tuser = '0;
      packet_tuser[`MTM_TU_QUEUE_MSB:`MTM_TU_QUEUE_LSB] = queue;
      packet_tuser[`MTM_TU_BEAM_MSB:`MTM_TU_BEAM_LSB] = beam;
      packet_tuser[`MTM_TU_POLICER_MSB:`MTM_TU_POLICER_LSB] = $urandom;
      packet_tuser[`MTM_TU_POLICE_EN] = $urandom;
      packet_tuser[`MTM_TU_MCAST] = (kind == KIND_MCAST);
      packet_tuser[`MTM_TU_GROUP_MSB:`MTM_TU_GROUP_LSB] = $urandom;
      packet_tuser[`MTM_TU_COLOR_MSB:`MTM_TU_COLOR_LSB] = color;
      packet_tuser[`MTM_TU_LEN_MSB:`MTM_TU_LEN_LSB] =
          (kind == KIND_LEN_ZERO) ? 0 :
          (kind == KIND_LEN_BIG) ? $urandom_range(MAX_PKT + 1, (1 << LEN_W) - 1) : length;
      kind_sent[kind] = kind_sent[kind] + 1;
    end
  endtask

  // Drive the packet on s_axis, one beat per handshake. Blocking writes at the falling
  // edge keep the source in step under both simulators.
  task automatic send_packet();
    integer index;
    reg taken;
    begin
      for (index = 0; index < packet_data.size(); index = index + 1) begin
        while ($urandom_range(
            0, 99
        ) < valid_gap_percent) begin
          s_axis_tvalid = 1'b0;
          @(negedge clk);
        end
        if (source_abort != 0) begin
          s_axis_tvalid = 1'b0;
          return;
        end
        s_axis_tvalid = 1'b1;
        s_axis_tdata = packet_data[index];
        s_axis_tkeep = packet_keep[index];
        s_axis_tlast = (index == packet_data.size() - 1);
        s_axis_tuser = (index == 0) ? packet_tuser : {$urandom, $urandom};
        taken = 1'b0;
        while (!taken) begin
          @(negedge clk);
          taken = source_taken;
          if (source_abort != 0) begin
            s_axis_tvalid = 1'b0;
            return;
          end
        end
      end
      s_axis_tvalid = 1'b0;
    end
  endtask

  task automatic send(input integer kind, input integer length);
    begin
      build_packet(kind, length);
      send_packet();
    end
  endtask

  // Drive the output readies
  always @(negedge clk) begin
    ib_ready  <= ($urandom_range(0, 99) < ib_ready_percent);
    hdr_ready <= ($urandom_range(0, 99) < hdr_ready_percent);
  end

  // Expected outputs
  typedef struct {
    reg [QUEUE_W-1:0] queue;
    reg [BEAM_W-1:0]  beam;
    reg [GROUP_W-1:0] group;
    reg               mcast;
    reg [1:0]         color;
    reg [LEN_W-1:0]   length;
    reg [3:0]         version;
    reg [1:0]         ecn;
  } header_t;

  typedef struct {
    reg [DATA_W-1:0] data;
    reg [KEEP_W-1:0] keep;
    reg              last;
    reg              len_error;
    integer          taken_cycle;
  } beat_t;

  header_t expected_headers[$];
  beat_t expected_beats[$];
  integer expected_metas = 0;

  // Model state of the packet on the input
  reg model_in_packet = 1'b0;
  reg model_orphan = 1'b0;
  reg model_discard = 1'b0;
  reg model_keep_fault = 1'b0;
  integer model_bytes = 0;
  integer model_length = 0;
  integer last_start = -100;
  integer starts = 0;
  integer meta_seen = 0;
  integer headers_seen = 0;
  integer beats_seen = 0;
  integer len_errors_seen = 0;
  integer idle_checks = 0;
  integer throughput_starts[$];

  function automatic integer count_lanes(input [KEEP_W-1:0] keep);
    integer lane;
    begin
      count_lanes = 0;
      for (lane = 0; lane < KEEP_W; lane = lane + 1) count_lanes = count_lanes + keep[lane];
    end
  endfunction

  function automatic bit keep_legal(input [KEEP_W-1:0] keep, input bit last);
    integer count;
    begin
      count = count_lanes(keep);
      keep_legal = (count != 0) && (keep == lanes(count)) && (last || count == KEEP_W);
    end
  endfunction

  // Take one accepted beat into the model
  task automatic model_beat();
    header_t header;
    beat_t beat;
    integer queue;
    integer beam;
    integer version;
    bit bad;
    begin
      if (!model_in_packet) begin
        queue = s_axis_tuser[`MTM_TU_QUEUE_MSB:`MTM_TU_QUEUE_LSB];
        beam = s_axis_tuser[`MTM_TU_BEAM_MSB:`MTM_TU_BEAM_LSB];
        model_length = s_axis_tuser[`MTM_TU_LEN_MSB:`MTM_TU_LEN_LSB];
        bad = (model_length == 0) || (model_length > MAX_PKT) ||
            (s_axis_tuser[`MTM_TU_COLOR_MSB:`MTM_TU_COLOR_LSB] == 3) ||
            (queue >= (1 << QUEUE_W)) || (beam >= (1 << BEAM_W)) ||
            (!s_axis_tuser[`MTM_TU_MCAST] && ((queue >> CLASS_W) != beam)) ||
            !keep_legal(s_axis_tkeep, s_axis_tlast);
        model_discard = bad;
        model_bytes = 0;
        model_keep_fault = 1'b0;
        if (bad) begin
          expected_metas = expected_metas + 1;
        end else begin
          version = s_axis_tdata[7:4];
          header.queue = queue;
          header.beam = beam;
          header.group = s_axis_tuser[`MTM_TU_GROUP_MSB:`MTM_TU_GROUP_LSB];
          header.mcast = s_axis_tuser[`MTM_TU_MCAST];
          header.color = s_axis_tuser[`MTM_TU_COLOR_MSB:`MTM_TU_COLOR_LSB];
          header.length = model_length;
          header.version = version;
          header.ecn = !s_axis_tkeep[1] ? 2'd0 : (version == 4) ? s_axis_tdata[9:8] :
              (version == 6) ? s_axis_tdata[13:12] : 2'd0;
          expected_headers.push_back(header);
        end
        starts = starts + 1;
        if (cycle - last_start < START_SPACING) fail("packet starts closer than 6 cycles");
        if (phase == 2) throughput_starts.push_back(cycle);
        last_start = cycle;
      end else begin
        if (!keep_legal(s_axis_tkeep, s_axis_tlast)) model_keep_fault = 1'b1;
      end
      model_bytes = model_bytes + count_lanes(s_axis_tkeep);
      if (!model_discard) begin
        beat.data = s_axis_tdata;
        beat.keep = s_axis_tkeep;
        beat.last = s_axis_tlast;
        beat.len_error = s_axis_tlast && (model_keep_fault || model_bytes != model_length);
        beat.taken_cycle = cycle;
        expected_beats.push_back(beat);
      end
      model_in_packet = !s_axis_tlast;
    end
  endtask

  // Compare what leaves with the model
  always @(posedge clk) begin
    cycle = cycle + 1;
    source_taken = s_axis_tvalid && s_axis_tready && rst_n;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: %0d cycles", cycle);
      $display("TEST FAILED");
      $finish;
    end

    if (!rst_n) begin
      expected_headers.delete();
      expected_beats.delete();
      expected_metas = 0;
      model_in_packet = 1'b0;
      model_orphan = 1'b0;
    end else begin
      // Metadata error pulses
      if (meta_error) begin
        meta_seen = meta_seen + 1;
        if (expected_metas == 0) fail("meta_error pulse with no metadata error expected");
        else expected_metas = expected_metas - 1;
      end

      if (!dp_rst) begin
        // Headers
        if (hdr_valid && hdr_ready) begin
          headers_seen = headers_seen + 1;
          if (expected_headers.size() == 0) begin
            fail("header with none expected");
          end else begin
            header_t header;
            header = expected_headers.pop_front();
            if (hdr_queue !== header.queue || hdr_beam !== header.beam ||
                hdr_group !== header.group || hdr_color !== header.color ||
                hdr_length !== header.length || hdr_ip_version !== header.version ||
                hdr_ecn !== header.ecn || hdr_mcast !== header.mcast || hdr_policed !== 1'b0)
              fail($sformatf(
                   "header q%0d b%0d c%0d len %0d v%0d ecn%0d, expected q%0d b%0d c%0d len %0d v%0d ecn%0d",
                   hdr_queue,
                   hdr_beam,
                   hdr_color,
                   hdr_length,
                   hdr_ip_version,
                   hdr_ecn,
                   header.queue,
                   header.beam,
                   header.color,
                   header.length,
                   header.version,
                   header.ecn
                   ));
          end
        end

        // Beats, with no idle cycle while an old enough beat is buffered
        if (expected_beats.size() != 0 && expected_beats[0].taken_cycle <= cycle - BEAT_LATENCY) begin
          idle_checks = idle_checks + 1;
          if (!ib_valid) fail("ib_valid low while a buffered beat is due");
        end
        if (ib_valid && ib_ready) begin
          beats_seen = beats_seen + 1;
          if (ib_len_error) len_errors_seen = len_errors_seen + 1;
          if (expected_beats.size() == 0) begin
            fail("beat with none expected");
          end else begin
            beat_t beat;
            beat = expected_beats.pop_front();
            if (ib_data !== beat.data || ib_keep !== beat.keep || ib_last !== beat.last ||
                ib_len_error !== beat.len_error)
              fail($sformatf(
                   "beat keep %h last %b err %b, expected keep %h last %b err %b",
                   ib_keep,
                   ib_last,
                   ib_len_error,
                   beat.keep,
                   beat.last,
                   beat.len_error
                   ));
          end
        end
      end

      // Accepted beats
      if (s_axis_tvalid && s_axis_tready) begin
        if (model_orphan && !accept_enable) fail("orphan beat taken while accept_enable is low");
        if (dp_rst || model_orphan) begin
          if (s_axis_tlast) model_orphan = 1'b0;
          else if (dp_rst) model_orphan = 1'b1;
          model_in_packet = !s_axis_tlast;
        end else begin
          if (!model_in_packet && !accept_enable) fail("packet start while accept_enable is low");
          model_beat();
        end
      end else if (dp_rst) begin
        model_orphan = model_in_packet;
      end

      // Everything buffered is lost at dp_rst
      if (dp_rst) begin
        expected_headers.delete();
        expected_beats.delete();
        expected_metas = 0;
      end
    end
  end

  // Wait until the model holds nothing more
  task automatic drain();
    integer waited;
    begin
      waited = 0;
      while ((expected_headers.size() != 0 || expected_beats.size() != 0 || expected_metas != 0)
             && waited < 200000) begin
        @(negedge clk);
        waited = waited + 1;
      end
      repeat (10) @(negedge clk);
      if (expected_headers.size() != 0 || expected_beats.size() != 0 || expected_metas != 0)
        fail($sformatf(
             "drain left %0d headers, %0d beats, %0d metadata errors",
             expected_headers.size(),
             expected_beats.size(),
             expected_metas
             ));
    end
  endtask

  task automatic datapath_reset(input integer hold);
    begin
      accept_enable <= 1'b0;
      repeat (hold) @(negedge clk);
      dp_rst <= 1'b1;
      @(negedge clk);
      dp_rst <= 1'b0;
      repeat ($urandom_range(5, 40)) @(negedge clk);
      accept_enable <= 1'b1;
    end
  endtask

  integer kind;
  integer count;
  bit traffic_done = 0;
  integer gap;

  initial begin
    for (kind = 0; kind < KINDS; kind = kind + 1) kind_sent[kind] = 0;
    $display("intake test: QUEUE_W %0d BEAM_W %0d", QUEUE_W, BEAM_W);

    // Reset with the source idle
    repeat (5) @(negedge clk);
    rst_n <= 1'b1;
    repeat (3) @(negedge clk);
    accept_enable <= 1'b1;

    // Phase 1: every metadata and length case, one by one
    phase = 1;
    $display("phase 1: directed metadata and length cases");
    valid_gap_percent = 0;
    for (kind = 0; kind < KINDS; kind = kind + 1) begin
      if (kind == KIND_RANGE && QUEUE_W == 8 && BEAM_W == 5) continue;
      send(kind, (kind == KIND_KEEP_PARTIAL || kind == KIND_MIDDLE_KEEP) ? 100 : random_length());
      send(KIND_GOOD, 64);
    end
    drain();

    // Phase 2: back-to-back 64-byte packets at full rate
    phase = 2;
    $display("phase 2: back-to-back 64-byte packets");
    ib_ready_percent  = 100;
    hdr_ready_percent = 100;
    valid_gap_percent = 0;
    repeat (400) send(KIND_GOOD, 64);
    s_axis_tvalid = 1'b0;
    drain();
    for (count = 11; count < throughput_starts.size(); count = count + 1) begin
      gap = throughput_starts[count] - throughput_starts[count-1];
      if (gap != START_SPACING) fail($sformatf("64-byte starts %0d cycles apart", gap));
    end
    $display("phase 2: %0d starts, every gap %0d cycles", throughput_starts.size(), START_SPACING);
    $display("phase 2: back-to-back large packets, one beat per cycle");
    repeat (20) send(KIND_GOOD, $urandom_range(4096, MAX_PKT));
    drain();

    // Phase 3: random traffic with backpressure and enable gaps
    phase = 3;
    $display("phase 3: %0d random packets", RANDOM_PACKETS);
    ib_ready_percent  = 70;
    hdr_ready_percent = 60;
    valid_gap_percent = 15;
    fork
      begin
        for (count = 0; count < RANDOM_PACKETS; count = count + 1) begin
          kind = ($urandom_range(0, 99) < 70) ? KIND_GOOD : $urandom_range(1, KINDS - 1);
          if (kind == KIND_RANGE && QUEUE_W == 8 && BEAM_W == 5) kind = KIND_GOOD;
          send(kind, random_length());
          if (count % 500 == 499) $display("phase 3: %0d packets sent", count + 1);
        end
        traffic_done = 1;
      end
      begin
        while (!traffic_done) begin
          repeat ($urandom_range(200, 2000)) @(negedge clk);
          ib_ready_percent = $urandom_range(0, 3) == 0 ? 0 : 90;
          accept_enable <= ($urandom_range(0, 3) != 0);
        end
      end
    join_any
    traffic_done = 1;
    wait fork;
    accept_enable <= 1'b1;
    ib_ready_percent = 80;
    drain();

    // Phase 4: datapath resets in mid-traffic, some in mid-packet
    phase = 4;
    $display("phase 4: dp_rst in mid-traffic");
    fork
      begin
        for (count = 0; count < 400; count = count + 1) begin
          kind = ($urandom_range(0, 99) < 85) ? KIND_GOOD : $urandom_range(1, KINDS - 1);
          if (kind == KIND_RANGE && QUEUE_W == 8 && BEAM_W == 5) kind = KIND_GOOD;
          send(kind, random_length());
        end
      end
      begin
        repeat (12) begin
          repeat ($urandom_range(100, 1500)) @(negedge clk);
          datapath_reset($urandom_range(0, 30));
        end
      end
    join
    drain();

    // Phase 5: full reset in mid-traffic, then a packet right after
    phase = 5;
    $display("phase 5: rst_n in mid-traffic");
    fork
      begin
        repeat (50) send(KIND_GOOD, random_length());
      end
      begin
        repeat (700) @(negedge clk);
        rst_n <= 1'b0;
        source_abort = 1;
        repeat (4) @(negedge clk);
        rst_n <= 1'b1;
      end
    join
    source_abort = 0;
    @(negedge clk);
    accept_enable <= 1'b1;
    repeat (20) send(KIND_GOOD, random_length());
    drain();

    $display(
        "intake test: %0d starts, %0d headers, %0d beats, %0d length errors, %0d metadata errors, %0d idle checks",
        starts, headers_seen, beats_seen, len_errors_seen, meta_seen, idle_checks);
    for (kind = 0; kind < KINDS; kind = kind + 1) begin
      if (kind_sent[kind] == 0 && !(kind == KIND_RANGE && QUEUE_W == 8 && BEAM_W == 5))
        fail($sformatf("packet kind %0d never sent", kind));
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", errors);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
