// Intake unit test

`include "mtm_defs.vh"

module mtm_intake_tb;

  parameter QUEUE_W = `MTM_QUEUE_W;
  parameter BEAM_W = `MTM_BEAM_W;
  parameter GROUP_W = `MTM_GROUP_W;
  parameter POLICER_W = `MTM_POLICER_W;
  parameter RANDOM_PACKETS = 3000;

  localparam CLASS_W = QUEUE_W - BEAM_W;
  localparam DATA_W = `MTM_DATA_W;
  localparam KEEP_W = `MTM_KEEP_W;
  localparam LEN_W = `MTM_LEN_W;
  localparam MAX_PKT = `MTM_MAX_PKT;
  localparam START_SPACING = 6;
  localparam BEAT_LATENCY = 4;
  localparam WATCHDOG_CYCLES = 4000000;
  localparam NUM_POLICERS = 1 << POLICER_W;
  localparam FRAC_W = `MTM_RATE_FRAC;
  localparam longint unsigned RESET_RATE = 64'hFFFFFF;
  localparam longint unsigned RESET_DEPTH = 16384;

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
  wire init_done;

  reg host_req_valid = 1'b0;
  wire host_req_ready;
  reg [`MTM_TABLE_W-1:0] host_req_table = `MTM_TBL_POLICER;
  reg [`MTM_OP_W-1:0] host_req_op = `MTM_OP_READ;
  reg [`MTM_FIELD_W-1:0] host_req_field = '0;
  reg [15:0] host_req_index = '0;
  reg [63:0] host_req_data = '0;
  wire host_rsp_valid;
  wire [`MTM_RC_W-1:0] host_rsp_code;
  wire [63:0] host_rsp_data;

  wire ev_valid;
  wire [`MTM_EV_W-1:0] ev_kind;
  wire [`MTM_DROP_W-1:0] ev_reason;
  wire [QUEUE_W-1:0] ev_queue;
  wire [1:0] ev_color;
  wire [LEN_W-1:0] ev_length;

  mtm_intake #(
      .QUEUE_W  (QUEUE_W),
      .BEAM_W   (BEAM_W),
      .POLICER_W(POLICER_W),
      .GROUP_W  (GROUP_W)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .dp_rst        (dp_rst),
      .accept_enable (accept_enable),
      .init_done     (init_done),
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
      .meta_error    (meta_error),
      .host_req_valid(host_req_valid),
      .host_req_ready(host_req_ready),
      .host_req_table(host_req_table),
      .host_req_op   (host_req_op),
      .host_req_field(host_req_field),
      .host_req_index(host_req_index),
      .host_req_data (host_req_data),
      .host_rsp_valid(host_rsp_valid),
      .host_rsp_code (host_rsp_code),
      .host_rsp_data (host_rsp_data),
      .ev_valid      (ev_valid),
      .ev_kind       (ev_kind),
      .ev_reason     (ev_reason),
      .ev_queue      (ev_queue),
      .ev_color      (ev_color),
      .ev_length     (ev_length)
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

  // Policer traffic settings
  integer police_percent = 50;
  integer policer_low = 0;
  integer policer_high = NUM_POLICERS - 1;
  integer color_fixed = -1;
  bit policer_out_of_range = 0;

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
        if (POLICER_W < 9 && $urandom_range(0, 2) == 0) begin
          policer_out_of_range = 1;
        end else if (QUEUE_W < 8 && $urandom_range(0, 1) == 0)
          queue = queue | (1 << $urandom_range(QUEUE_W, 7));
        else if (BEAM_W < 5) beam = beam | (1 << $urandom_range(BEAM_W, 4));
        else beam = (beam + 1) % 32;
      end
      packet_tuser = '0;
      packet_tuser[`MTM_TU_QUEUE_MSB:`MTM_TU_QUEUE_LSB] = queue;
      packet_tuser[`MTM_TU_BEAM_MSB:`MTM_TU_BEAM_LSB] = beam;
      packet_tuser[`MTM_TU_POLICER_MSB:`MTM_TU_POLICER_LSB] =
          $urandom_range(policer_low, policer_high);
      packet_tuser[`MTM_TU_POLICE_EN] = ($urandom_range(0, 99) < police_percent);
      packet_tuser[`MTM_TU_MCAST] = (kind == KIND_MCAST);
      packet_tuser[`MTM_TU_GROUP_MSB:`MTM_TU_GROUP_LSB] = $urandom;
      packet_tuser[`MTM_TU_COLOR_MSB:`MTM_TU_COLOR_LSB] = color;
      packet_tuser[`MTM_TU_LEN_MSB:`MTM_TU_LEN_LSB] =
          (kind == KIND_LEN_ZERO) ? 0 :
          (kind == KIND_LEN_BIG) ? $urandom_range(MAX_PKT + 1, (1 << LEN_W) - 1) : length;
      if (policer_out_of_range) begin
        packet_tuser[`MTM_TU_POLICE_EN] = 1'b1;
        packet_tuser[`MTM_TU_POLICER_MSB:`MTM_TU_POLICER_LSB] = NUM_POLICERS;
        policer_out_of_range = 0;
      end
      if (color_fixed >= 0) packet_tuser[`MTM_TU_COLOR_MSB:`MTM_TU_COLOR_LSB] = color_fixed;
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
    bit               police;
    integer           policer;
    longint           time_stamp;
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
            (s_axis_tuser[`MTM_TU_POLICE_EN] &&
             s_axis_tuser[`MTM_TU_POLICER_MSB:`MTM_TU_POLICER_LSB] >= NUM_POLICERS) ||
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
          header.police = s_axis_tuser[`MTM_TU_POLICE_EN];
          header.policer = s_axis_tuser[`MTM_TU_POLICER_MSB:`MTM_TU_POLICER_LSB];
          header.time_stamp = cycle + 1;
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

  // Policer model, in the arithmetic of the specification
  longint unsigned po_cir[NUM_POLICERS];
  longint unsigned po_pir[NUM_POLICERS];
  longint unsigned po_cbs[NUM_POLICERS];
  longint unsigned po_pbs[NUM_POLICERS];
  integer po_mode[NUM_POLICERS];
  longint unsigned po_tc[NUM_POLICERS];
  longint unsigned po_tp[NUM_POLICERS];
  longint po_time[NUM_POLICERS];
  bit model_exact = 1;
  integer inexact_colors = 0;
  integer colors_seen[3] = '{0, 0, 0};
  integer policed_seen = 0;
  integer expected_events = 0;
  integer events_seen = 0;
  reg [QUEUE_W-1:0] event_queue;
  reg [LEN_W-1:0] event_length;
  longint max_elapsed = 0;

  typedef struct {
    longint time_stamp;
    bit write;
    integer field;
    integer index;
    longint unsigned value;
    bit expected_known;
    longint unsigned expected;
    bit observed_known;
    longint unsigned observed;
  } host_event_t;

  host_event_t host_events[$];
  host_event_t read_checks[$];
  integer host_reads_checked = 0;
  longint last_read_time = -1;

  task automatic policer_reset_model();
    integer index;
    begin
      for (index = 0; index < NUM_POLICERS; index = index + 1) begin
        po_cir[index] = RESET_RATE;
        po_pir[index] = RESET_RATE;
        po_cbs[index] = RESET_DEPTH;
        po_pbs[index] = RESET_DEPTH;
        po_mode[index] = 0;
        po_tc[index] = RESET_DEPTH << FRAC_W;
        po_tp[index] = RESET_DEPTH << FRAC_W;
        po_time[index] = -1;
      end
      host_events.delete();
      read_checks.delete();
    end
  endtask

  // Refill both buckets up to time t
  task automatic policer_refill(input integer index, input longint t);
    longint elapsed;
    longint unsigned tc;
    longint unsigned tp;
    begin
      if (po_time[index] >= 0) begin
        elapsed = t - po_time[index];
        if (elapsed < 0) fail($sformatf("policer %0d refilled backwards in time", index));
        if (elapsed > max_elapsed) max_elapsed = elapsed;
        if (elapsed > 64'd1 << 30) elapsed = 64'd1 << 30;
        tc = po_tc[index] + elapsed * po_cir[index];
        tp = po_tp[index] + elapsed * po_pir[index];
        po_tc[index] = (tc > (po_cbs[index] << FRAC_W)) ? (po_cbs[index] << FRAC_W) : tc;
        po_tp[index] = (tp > (po_pbs[index] << FRAC_W)) ? (po_pbs[index] << FRAC_W) : tp;
      end
      po_time[index] = t;
    end
  endtask

  task automatic police_packet(input integer index, input longint t, input [1:0] given,
                               input integer length, output [1:0] color, output bit drop);
    longint unsigned bytes;
    reg [1:0] in_color;
    begin
      policer_refill(index, t);
      bytes = longint'(length) << FRAC_W;
      in_color = (po_mode[index] & 1) ? given : 2'd0;
      if (in_color == 2 || po_tp[index] < bytes) begin
        color = 2;
      end else if (in_color == 1 || po_tc[index] < bytes) begin
        color = 1;
        po_tp[index] = po_tp[index] - bytes;
      end else begin
        color = 0;
        po_tc[index] = po_tc[index] - bytes;
        po_tp[index] = po_tp[index] - bytes;
      end
      drop = (color == 2) && ((po_mode[index] & 2) != 0);
    end
  endtask

  function automatic longint unsigned policer_field(input integer index, input integer field);
    case (field)
      `MTM_FLD_PO_CIR: policer_field = po_cir[index];
      `MTM_FLD_PO_PIR: policer_field = po_pir[index];
      `MTM_FLD_PO_CBS: policer_field = po_cbs[index];
      `MTM_FLD_PO_PBS: policer_field = po_pbs[index];
      `MTM_FLD_PO_MODE: policer_field = po_mode[index];
      `MTM_FLD_PO_TC: policer_field = po_tc[index];
      default: policer_field = po_tp[index];
    endcase
  endfunction

  task automatic compare_read(input host_event_t read_event);
    begin
      host_reads_checked = host_reads_checked + 1;
      if (model_exact && read_event.observed !== read_event.expected)
        fail($sformatf(
             "policer %0d field %0d read %0h, expected %0h",
             read_event.index,
             read_event.field,
             read_event.observed,
             read_event.expected
             ));
    end
  endtask

  // Apply host operations up to time t, in time order, before the packet at t
  task automatic policer_run_events(input longint t);
    host_event_t host_event;
    begin
      while (host_events.size() != 0 && host_events[0].time_stamp <= t) begin
        host_event = host_events.pop_front();
        policer_refill(host_event.index, host_event.time_stamp);
        if (host_event.write) begin
          case (host_event.field)
            `MTM_FLD_PO_CIR: po_cir[host_event.index] = host_event.value & 64'hFFFFFF;
            `MTM_FLD_PO_PIR: po_pir[host_event.index] = host_event.value & 64'hFFFFFF;
            `MTM_FLD_PO_CBS: po_cbs[host_event.index] = host_event.value & 64'hFFFFFF;
            `MTM_FLD_PO_PBS: po_pbs[host_event.index] = host_event.value & 64'hFFFFFF;
            default: po_mode[host_event.index] = host_event.value & 3;
          endcase
        end else begin
          host_event.expected = policer_field(host_event.index, host_event.field);
          host_event.expected_known = 1;
          if (host_event.observed_known) compare_read(host_event);
          else read_checks.push_back(host_event);
        end
      end
    end
  endtask

  // Host access, one request at a time
  integer host_pending = 0;
  reg [`MTM_RC_W-1:0] host_last_code;
  reg [63:0] host_last_data;

  task automatic host_access(input [`MTM_TABLE_W-1:0] table_id, input [`MTM_OP_W-1:0] op,
                             input integer field, input integer index, input longint data);
    begin
      @(negedge clk);
      host_req_valid = 1'b1;
      host_req_table = table_id;
      host_req_op = op;
      host_req_field = field;
      host_req_index = index;
      host_req_data = data;
      host_pending = 1;
      @(negedge clk);
      while (host_req_valid) @(negedge clk);
      while (host_pending) @(negedge clk);
    end
  endtask

  task automatic policer_write(input integer index, input integer field, input longint value);
    begin
      host_access(`MTM_TBL_POLICER, `MTM_OP_WRITE, field, index, value);
      if (host_last_code != `MTM_RC_OK)
        fail($sformatf("policer write answered %0d", host_last_code));
    end
  endtask

  task automatic policer_read(input integer index, input integer field);
    begin
      host_access(`MTM_TBL_POLICER, `MTM_OP_READ, field, index, 0);
      if (host_last_code != `MTM_RC_OK)
        fail($sformatf("policer read answered %0d", host_last_code));
    end
  endtask

  task automatic expect_code(input [`MTM_TABLE_W-1:0] table_id, input [`MTM_OP_W-1:0] op,
                             input integer field, input integer index, input integer code);
    begin
      host_access(table_id, op, field, index, 64'h1234);
      if (host_last_code != code)
        fail($sformatf(
             "request table %0d op %0d field %0d index %0d answered %0d, expected %0d",
             table_id,
             op,
             field,
             index,
             host_last_code,
             code
             ));
    end
  endtask

  // Watch the host port, called from the main checker after the cycle count moves
  task automatic host_monitor();
    if (host_req_valid && host_req_ready && rst_n) begin
      host_event_t host_event;
      host_event.time_stamp = cycle;
      host_event.write = (host_req_op == `MTM_OP_WRITE);
      host_event.field = host_req_field;
      host_event.index = host_req_index;
      host_event.value = host_req_data;
      host_event.expected_known = 0;
      host_event.observed_known = 0;
      if (init_done && host_req_table == `MTM_TBL_POLICER &&
          (host_req_op == `MTM_OP_READ || (host_req_op == `MTM_OP_WRITE && host_req_field <= 4))
          && host_req_field <= 6 && host_req_index < NUM_POLICERS)
        host_events.push_back(host_event);
      last_read_time = cycle;
      host_req_valid <= 1'b0;
    end
    if (host_rsp_valid && rst_n) begin
      if (!host_pending) fail("host answer with no request");
      host_last_code = host_rsp_code;
      host_last_data = host_rsp_data;
      host_pending = 0;
      if (host_req_op == `MTM_OP_READ && host_rsp_code == `MTM_RC_OK) begin
        if (host_events.size() != 0 && host_events[$].time_stamp == last_read_time) begin
          host_events[$].observed = host_rsp_data;
          host_events[$].observed_known = 1;
        end else if (read_checks.size() != 0 && read_checks[$].time_stamp == last_read_time) begin
          read_checks[$].observed = host_rsp_data;
          read_checks[$].observed_known = 1;
          compare_read(read_checks.pop_back());
        end
      end
    end
  endtask

  bit init_seen = 0;
  integer reset_cycle = 0;

  // Compare what leaves with the model
  always @(posedge clk) begin
    cycle = cycle + 1;
    if (!rst_n) begin
      init_seen = 0;
      reset_cycle = cycle;
    end
    host_monitor();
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
      expected_events = 0;
      model_in_packet = 1'b0;
      model_orphan = 1'b0;
      model_exact = 1;
      policer_reset_model();
    end else begin
      // Policed drop events, one cycle after their header
      if (ev_valid) begin
        events_seen = events_seen + 1;
        if (expected_events == 0) begin
          fail("policed drop event with none expected");
        end else begin
          expected_events = expected_events - 1;
          if (ev_kind !== `MTM_EV_DROP || ev_reason !== `MTM_DROP_POLICED ||
              ev_queue !== event_queue || ev_color !== `MTM_COLOR_RED ||
              ev_length !== event_length)
            fail($sformatf(
                 "event kind %0d reason %0d q%0d c%0d len %0d", ev_kind, ev_reason, ev_queue,
                 ev_color, ev_length));
        end
      end
      if (init_done && !init_seen) begin
        init_seen = 1;
        if (cycle - reset_cycle > NUM_POLICERS + 4) fail("policer initialization too slow");
      end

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
            reg [1:0] color;
            bit drop;
            header = expected_headers.pop_front();
            color = header.color;
            drop = 0;
            if (header.police) begin
              policer_run_events(header.time_stamp);
              police_packet(header.policer, header.time_stamp, header.color, header.length,
                            color, drop);
              if (!model_exact && hdr_color !== color) begin
                color = hdr_color;
                drop = hdr_policed;
                inexact_colors = inexact_colors + 1;
              end
              colors_seen[color] = colors_seen[color] + 1;
              if (drop) policed_seen = policed_seen + 1;
            end
            if (drop) expected_events = expected_events + 1;
            event_queue = hdr_queue;
            event_length = hdr_length;
            if (hdr_queue !== header.queue || hdr_beam !== header.beam ||
                hdr_group !== header.group || hdr_color !== color ||
                hdr_length !== header.length || hdr_ip_version !== header.version ||
                hdr_ecn !== header.ecn || hdr_mcast !== header.mcast || hdr_policed !== drop)
              fail($sformatf(
                   "header q%0d b%0d c%0d p%0d len %0d v%0d ecn%0d, expected q%0d b%0d c%0d p%0d len %0d v%0d ecn%0d (policer %0d at %0d)",
                   hdr_queue,
                   hdr_beam,
                   hdr_color,
                   hdr_policed,
                   hdr_length,
                   hdr_ip_version,
                   hdr_ecn,
                   header.queue,
                   header.beam,
                   color,
                   drop,
                   header.length,
                   header.version,
                   header.ecn,
                   header.police ? header.policer : -1,
                   header.time_stamp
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

      // Everything buffered is lost at dp_rst, and whether a packet in flight was
      // charged to its policer is not defined
      if (dp_rst) begin
        expected_headers.delete();
        expected_beats.delete();
        expected_metas = 0;
        expected_events = 0;
        model_exact = 0;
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
      policer_run_events(cycle + 1000);
      if (read_checks.size() != 0) fail("policer read not answered");
      if (expected_events != 0) fail("policed drop event missing");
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

    // Hold the header output until the header queue fills. A slow policer keeps every
    // charge in its buckets, so the reads after the hold show a packet charged twice.
    $display("phase 2: policed headers held back until the header queue fills");
    policer_low = 1 % NUM_POLICERS;
    policer_high = policer_low;
    policer_write(policer_low, `MTM_FLD_PO_CIR, 1 << 8);
    policer_write(policer_low, `MTM_FLD_PO_PIR, 1 << 9);
    policer_write(policer_low, `MTM_FLD_PO_CBS, 2000);
    policer_write(policer_low, `MTM_FLD_PO_PBS, 4000);
    police_percent = 100;
    hdr_ready_percent = 0;
    count = starts;
    fork
      repeat (8) send(KIND_GOOD, 64);
      begin
        repeat (300) @(negedge clk);
        if (starts - count != 4)
          fail($sformatf("%0d packets started while headers were held, expected 4",
                         starts - count));
        hdr_ready_percent = 100;
      end
    join
    police_percent = 50;
    drain();
    policer_read(policer_low, `MTM_FLD_PO_TC);
    policer_read(policer_low, `MTM_FLD_PO_TP);
    drain();

    // Restore the reset rates and depths
    policer_write(policer_low, `MTM_FLD_PO_CIR, RESET_RATE);
    policer_write(policer_low, `MTM_FLD_PO_PIR, RESET_RATE);
    policer_write(policer_low, `MTM_FLD_PO_CBS, RESET_DEPTH);
    policer_write(policer_low, `MTM_FLD_PO_PBS, RESET_DEPTH);
    policer_low = 0;
    policer_high = NUM_POLICERS - 1;

    // Phase 6: policers through the host port, at line rate and spread out
    phase = 6;
    $display("phase 6: policer table access");
    ib_ready_percent  = 100;
    hdr_ready_percent = 100;
    valid_gap_percent = 0;
    expect_code(`MTM_TBL_ADMIT_QUEUE, `MTM_OP_READ, 0, 0, `MTM_RC_BAD_TABLE);
    expect_code(`MTM_TBL_POLICER, `MTM_OP_FLUSH, 0, 0, `MTM_RC_BAD_OP);
    expect_code(`MTM_TBL_POLICER, `MTM_OP_READ, 7, 0, `MTM_RC_BAD_FIELD);
    expect_code(`MTM_TBL_POLICER, `MTM_OP_WRITE, `MTM_FLD_PO_TC, 0, `MTM_RC_BAD_FIELD);
    expect_code(`MTM_TBL_POLICER, `MTM_OP_WRITE, `MTM_FLD_PO_TP, 0, `MTM_RC_BAD_FIELD);
    expect_code(`MTM_TBL_POLICER, `MTM_OP_READ, 0, NUM_POLICERS, `MTM_RC_BAD_INDEX);
    for (count = 0; count <= 6; count = count + 1) policer_read(NUM_POLICERS - 1, count);
    drain();

    $display("phase 6: one policer at line rate, color-blind");
    police_percent = 100;
    policer_low = 5 % NUM_POLICERS;
    policer_high = 5 % NUM_POLICERS;
    policer_write(policer_low, `MTM_FLD_PO_CIR, 1 << 20);
    policer_write(policer_low, `MTM_FLD_PO_PIR, 2 << 20);
    policer_write(policer_low, `MTM_FLD_PO_CBS, 3000);
    policer_write(policer_low, `MTM_FLD_PO_PBS, 6000);
    repeat (300) send(KIND_GOOD, $urandom_range(40, 1500));
    drain();

    $display("phase 6: color-aware, red dropped");
    policer_write(policer_low, `MTM_FLD_PO_MODE, 3);
    repeat (300) send(KIND_GOOD, $urandom_range(40, 1500));
    drain();

    $display("phase 6: 64-byte packets back to back to one policer");
    policer_write(policer_low, `MTM_FLD_PO_MODE, 0);
    policer_write(policer_low, `MTM_FLD_PO_CIR, 5 << 20);
    policer_write(policer_low, `MTM_FLD_PO_PIR, 9 << 20);
    repeat (400) send(KIND_GOOD, 64);
    drain();

    $display("phase 6: many policers with header backpressure");
    policer_low = 0;
    policer_high = (NUM_POLICERS > 16) ? 15 : NUM_POLICERS - 1;
    for (count = policer_low; count <= policer_high; count = count + 1) begin
      policer_write(count, `MTM_FLD_PO_CIR, $urandom_range(1 << 14, 4 << 20));
      policer_write(count, `MTM_FLD_PO_PIR, $urandom_range(4 << 20, 8 << 20));
      policer_write(count, `MTM_FLD_PO_CBS, $urandom_range(200, 20000));
      policer_write(count, `MTM_FLD_PO_PBS, $urandom_range(2000, 30000));
      policer_write(count, `MTM_FLD_PO_MODE, $urandom_range(0, 3));
    end
    hdr_ready_percent = 50;
    valid_gap_percent = 10;
    repeat (600) send(KIND_GOOD, random_length() % 3000 + 1);
    drain();

    $display("phase 6: host writes and reads during traffic");
    policer_high = (NUM_POLICERS > 4) ? 3 : NUM_POLICERS - 1;
    traffic_done = 0;
    fork
      begin
        repeat (800) send(KIND_GOOD, $urandom_range(40, 2000));
        traffic_done = 1;
      end
      begin
        while (!traffic_done) begin
          repeat ($urandom_range(0, 60)) @(negedge clk);
          if ($urandom_range(0, 1) == 0)
            policer_write($urandom_range(policer_low, policer_high), $urandom_range(0, 4),
                          $urandom_range(0, 3) == 0 ? $urandom_range(0, 3) :
                          $urandom_range(1 << 12, 6 << 20));
          else policer_read($urandom_range(policer_low, policer_high), $urandom_range(0, 6));
        end
      end
    join
    for (count = policer_low; count <= policer_high; count = count + 1) begin
      policer_write(count, `MTM_FLD_PO_CBS, $urandom_range(3000, 20000));
      policer_write(count, `MTM_FLD_PO_PBS, $urandom_range(3000, 30000));
    end
    drain();

    $display("phase 6: an idle policer across several time wraps");
    policer_low = 7 % NUM_POLICERS;
    policer_high = policer_low;
    policer_write(policer_low, `MTM_FLD_PO_MODE, 0);
    policer_write(policer_low, `MTM_FLD_PO_CIR, 1 << 17);
    policer_write(policer_low, `MTM_FLD_PO_PIR, 1 << 18);
    policer_write(policer_low, `MTM_FLD_PO_CBS, 4000);
    policer_write(policer_low, `MTM_FLD_PO_PBS, 8000);
    hdr_ready_percent = 100;
    valid_gap_percent = 0;
    repeat (30) send(KIND_GOOD, 1000);
    drain();
    repeat (70000) @(negedge clk);
    count = colors_seen[0];
    repeat (4) send(KIND_GOOD, 1000);
    drain();
    if (colors_seen[0] - count != 4) fail("idle policer not refilled across the time wraps");
    policer_read(policer_low, `MTM_FLD_PO_TC);
    policer_read(policer_low, `MTM_FLD_PO_TP);
    drain();
    police_percent = 50;
    policer_low = 0;
    policer_high = NUM_POLICERS - 1;
    $display("phase 6: colors %0d green %0d yellow %0d red, %0d policed, %0d reads checked",
             colors_seen[0], colors_seen[1], colors_seen[2], policed_seen, host_reads_checked);
    if (colors_seen[1] == 0 || colors_seen[2] == 0 || policed_seen == 0)
      fail("policer colors not all seen");

    // Phase 3: random traffic with backpressure and enable gaps
    traffic_done = 0;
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

    $display("intake test: %0d policed drop events, %0d inexact colors after dp_rst, longest gap on one policer %0d cycles",
             events_seen, inexact_colors, max_elapsed);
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
