// Admit unit test

`include "mtm_defs.vh"

module mtm_admit_tb;

  parameter QUEUE_W = 4;
  parameter BEAM_W = 2;
  parameter BUF_W = 8;
  parameter REC_W = 6;
  parameter ENT_W = 5;
  parameter GROUP_W = 8;
  parameter RANDOM_PACKETS = 4000;

  localparam CLASS_W = QUEUE_W - BEAM_W;
  localparam NQ = 1 << QUEUE_W;
  localparam NB = 1 << BEAM_W;
  localparam TOTAL_BUFFERS = 1 << BUF_W;
  localparam TOTAL_RECORDS = 1 << REC_W;
  localparam TOTAL_ENTRIES = 1 << ENT_W;
  localparam DATA_W = `MTM_DATA_W;
  localparam KEEP_W = `MTM_KEEP_W;
  localparam LEN_W = `MTM_LEN_W;
  localparam MAX_PKT = `MTM_MAX_PKT;
  localparam ADMIT = 7;

  // Timing of the unit: the decision of each copy is seen on the unit's decide strobe,
  // and any release, entry return, flag change or host write taken at least
  // APPLY_WINDOW cycles before the decision is already counted in it.
  localparam APPLY_WINDOW = 40;
  localparam WATCHDOG_CYCLES = 4000000;

  reg clk = 1'b0;
  always #5 clk = ~clk;

  reg rst_n = 1'b0;
  reg dp_rst = 1'b0;
  wire init_done;
  reg [3:0] cfg_alpha = 4'd6;

  reg hdr_valid = 1'b0;
  wire hdr_ready;
  reg [QUEUE_W-1:0] hdr_queue = '0;
  reg [BEAM_W-1:0] hdr_beam = '0;
  reg hdr_mcast = 1'b0;
  reg [GROUP_W-1:0] hdr_group = '0;
  reg [1:0] hdr_color = '0;
  reg [LEN_W-1:0] hdr_length = '0;
  reg hdr_policed = 1'b0;
  reg [3:0] hdr_ip_version = 4'd4;
  reg [1:0] hdr_ecn = '0;

  reg ib_valid = 1'b0;
  wire ib_ready;
  reg [DATA_W-1:0] ib_data = '0;
  reg [KEEP_W-1:0] ib_keep = '0;
  reg ib_last = 1'b0;
  reg ib_len_error = 1'b0;

  wire pk_valid;
  reg pk_ready = 1'b1;
  wire [DATA_W-1:0] pk_data;
  wire [KEEP_W-1:0] pk_keep;
  wire pk_last;
  wire pk_len_error;
  wire pk_first;
  wire [CLASS_W-1:0] pk_class;
  wire [NB-1:0] pk_copy_mask;
  wire [`MTM_REFCNT_W-1:0] pk_copies;
  wire [QUEUE_W-1:0] pk_owner;
  wire [LEN_W-1:0] pk_length;
  wire [1:0] pk_color;

  reg rl_valid = 1'b0;
  wire rl_ready;
  reg [QUEUE_W-1:0] rl_queue = '0;
  reg [LEN_W-1:0] rl_length = '0;
  reg rl_copy = 1'b0;
  reg rl_entry = 1'b0;
  reg rl_free = 1'b0;
  reg [QUEUE_W-1:0] rl_owner = '0;

  reg qf_valid = 1'b0;
  reg [QUEUE_W-1:0] qf_queue = '0;
  reg qf_flush = 1'b0;
  reg qf_quarantine = 1'b0;
  wire qf_room;
  reg entry_free = 1'b0;

  reg host_req_valid = 1'b0;
  wire host_req_ready;
  reg [`MTM_TABLE_W-1:0] host_req_table = '0;
  reg [`MTM_OP_W-1:0] host_req_op = '0;
  reg [`MTM_FIELD_W-1:0] host_req_field = '0;
  reg [15:0] host_req_index = '0;
  reg [63:0] host_req_data = '0;
  wire host_rsp_valid;
  wire [`MTM_RC_W-1:0] host_rsp_code;
  wire [63:0] host_rsp_data;

  wire drop_valid;
  wire [`MTM_DROP_W-1:0] drop_reason;
  wire pk_marked;
  reg [15:0] cfg_lfsr_seed = 16'd1;
  reg lfsr_load = 1'b0;
  wire ev_valid;
  wire [`MTM_EV_W-1:0] ev_kind;
  wire [`MTM_DROP_W-1:0] ev_reason;
  wire [QUEUE_W-1:0] ev_queue;
  wire [1:0] ev_color;
  wire [LEN_W-1:0] ev_length;

  mtm_admit #(
      .QUEUE_W(QUEUE_W),
      .BEAM_W (BEAM_W),
      .BUF_W  (BUF_W),
      .REC_W  (REC_W),
      .ENT_W  (ENT_W),
      .GROUP_W(GROUP_W)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .dp_rst        (dp_rst),
      .init_done     (init_done),
      .cfg_alpha     (cfg_alpha),
      .cfg_lfsr_seed (cfg_lfsr_seed),
      .lfsr_load     (lfsr_load),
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
      .pk_valid      (pk_valid),
      .pk_ready      (pk_ready),
      .pk_data       (pk_data),
      .pk_keep       (pk_keep),
      .pk_last       (pk_last),
      .pk_len_error  (pk_len_error),
      .pk_first      (pk_first),
      .pk_class      (pk_class),
      .pk_copy_mask  (pk_copy_mask),
      .pk_copies     (pk_copies),
      .pk_owner      (pk_owner),
      .pk_length     (pk_length),
      .pk_color      (pk_color),
      .pk_marked     (pk_marked),
      .rl_valid      (rl_valid),
      .rl_ready      (rl_ready),
      .rl_queue      (rl_queue),
      .rl_length     (rl_length),
      .rl_copy       (rl_copy),
      .rl_entry      (rl_entry),
      .rl_free       (rl_free),
      .rl_owner      (rl_owner),
      .qf_valid      (qf_valid),
      .qf_queue      (qf_queue),
      .qf_flush      (qf_flush),
      .qf_quarantine (qf_quarantine),
      .qf_room       (qf_room),
      .entry_free    (entry_free),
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
      .drop_valid    (drop_valid),
      .drop_reason   (drop_reason),
      .ev_valid      (ev_valid),
      .ev_kind       (ev_kind),
      .ev_reason     (ev_reason),
      .ev_queue      (ev_queue),
      .ev_color      (ev_color),
      .ev_length     (ev_length)
  );

  integer errors = 0;
  integer cycle = 0;
  integer epoch = 0;

  task automatic fail(input string message);
    begin
      $error("cycle %0d: %s", cycle, message);
      errors = errors + 1;
    end
  endtask

  function automatic integer buffers_of(input integer length);
    buffers_of = (length + 255) / 256;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model of the buffer rules
  // ---------------------------------------------------------------------------

  typedef struct {
    integer usage[NQ];
    integer charged[NQ];
    integer reserved[NQ];
    bit flush[NQ];
    bit quarantine[NQ];
    integer beam_usage[NB];
    integer cap[NB];
    integer free_buffers;
    integer free_records;
    integer free_entries;
  } state_t;

  state_t base;
  state_t scratch;
  bit capable_now = 0;
  integer alpha_k = 6;

  // Groups, WRED profiles and averages as the host set them
  bit [31:0] group_mask[256];
  integer profile_of[NQ];
  integer wred_min[16][3];
  integer wred_max[16][3];
  integer wred_slope[16][3];
  integer wred_ecn[16][3];
  integer wred_shift[16];
  longint average[NQ];
  integer lfsr_state = 1;
  integer draws_made = 0;
  integer marks_made = 0;
  integer wred_drops = 0;
  integer copies_decided = 0;

  // Copies of the packet being decided
  bit pkt_owner_valid = 0;
  integer pkt_owner = 0;
  integer pkt_mask = 0;
  integer pkt_copies = 0;
  bit pkt_marked = 0;

  // Events that the unit may or may not have counted yet
  localparam EV_RELEASE = 0;
  localparam EV_ENTRY = 1;
  localparam EV_FLAGS = 2;
  localparam EV_RESERVED = 3;
  localparam EV_CAP = 4;

  typedef struct {
    integer kind;
    integer time_taken;
    integer queue;
    integer owner;
    integer nbuf;
    bit copy;
    bit entry;
    bit free;
    integer value;
    bit flush;
    bit quarantine;
  } event_t;

  event_t releases[$];
  event_t entries[$];
  event_t flag_events[$];
  event_t host_events[$];

  task automatic reset_state(input bit full);
    integer index;
    begin
      for (index = 0; index < NQ; index = index + 1) begin
        base.usage[index] = 0;
        base.charged[index] = 0;
        base.flush[index] = 0;
        base.quarantine[index] = 0;
        if (full) base.reserved[index] = 0;
      end
      for (index = 0; index < NB; index = index + 1) begin
        base.beam_usage[index] = 0;
        if (full) base.cap[index] = TOTAL_BUFFERS;
      end
      base.free_buffers = TOTAL_BUFFERS;
      base.free_records = TOTAL_RECORDS;
      base.free_entries = TOTAL_ENTRIES;
      for (index = 0; index < NQ; index = index + 1) begin
        average[index] = 0;
        if (full) profile_of[index] = 0;
      end
      if (full) begin
        for (index = 0; index < 256; index = index + 1) group_mask[index] = 0;
        for (index = 0; index < 16; index = index + 1) begin
          for (int color = 0; color < 3; color++) begin
            wred_min[index][color] = 32768;
            wred_max[index][color] = 32768;
            wred_slope[index][color] = 0;
            wred_ecn[index][color] = 0;
          end
          wred_shift[index] = 0;
        end
        lfsr_state = 1;
      end
      pkt_owner_valid = 0;
    end
  endtask

  function automatic integer lfsr_step(input integer state);
    lfsr_step = (state >> 1) ^ ((state & 1) ? 32'hB400 : 0);
  endfunction

  // The WRED check of a copy on the average before its own update
  typedef struct {
    bit in_range;
    bit selected;
    bit ecn;
  } wred_t;

  function automatic wred_t wred_check(input integer queue, input integer color);
    wred_t result;
    integer set;
    longint level;
    begin
      set = profile_of[queue];
      level = average[queue] >> 8;
      result.in_range = 0;
      result.selected = 0;
      result.ecn = wred_ecn[set][color];
      if (level >= wred_max[set][color]) result.selected = 1;
      else if (level >= wred_min[set][color]) begin
        result.in_range = 1;
        result.selected = longint'(lfsr_state) < (level - wred_min[set][color]) *
            longint'(wred_slope[set][color]);
      end
      wred_check = result;
    end
  endfunction

  task automatic apply_event(inout state_t state, input event_t item);
    begin
      case (item.kind)
        EV_RELEASE: begin
          if (item.copy) begin
            state.usage[item.queue] = state.usage[item.queue] - item.nbuf;
            state.beam_usage[item.queue>>CLASS_W] = state.beam_usage[item.queue>>CLASS_W] - item.nbuf;
          end
          if (item.free) begin
            state.charged[item.owner] = state.charged[item.owner] - item.nbuf;
            state.free_buffers = state.free_buffers + item.nbuf;
            state.free_records = state.free_records + 1;
          end
          if (item.entry) state.free_entries = state.free_entries + 1;
        end
        EV_ENTRY: state.free_entries = state.free_entries + 1;
        EV_FLAGS: begin
          state.flush[item.queue] = item.flush;
          state.quarantine[item.queue] = item.quarantine;
        end
        EV_RESERVED: state.reserved[item.queue] = item.value;
        default: state.cap[item.queue] = item.value;
      endcase
    end
  endtask

  function automatic integer shared_free_of(input state_t state);
    integer index;
    integer unused_sum;
    begin
      unused_sum = 0;
      for (index = 0; index < NQ; index = index + 1) begin
        if (state.reserved[index] > state.charged[index])
          unused_sum = unused_sum + state.reserved[index] - state.charged[index];
      end
      shared_free_of = state.free_buffers - unused_sum;
    end
  endfunction

  // The admission rule, in the order the checks are made
  function automatic integer decide_model(input state_t state, input integer queue,
                                          input integer length, input bit policed,
                                          input bit pseudo, input bit owner_exists,
                                          input wred_t wred);
    integer nbuf;
    integer beam;
    integer unused;
    integer shared;
    integer scaled;
    begin
      nbuf = buffers_of(length);
      beam = queue >> CLASS_W;
      unused = (state.reserved[queue] > state.charged[queue]) ?
          state.reserved[queue] - state.charged[queue] : 0;
      shared = shared_free_of(state);
      scaled = (shared < 0) ? 0 : shared;
      scaled = (alpha_k >= 6) ? scaled * (1 << ((alpha_k > 9 ? 9 : alpha_k) - 6)) :
          scaled / (1 << (6 - alpha_k));
      if (pseudo) decide_model = policed ? `MTM_DROP_POLICED : `MTM_DROP_ERROR;
      else if (state.flush[queue]) decide_model = `MTM_DROP_FLUSH;
      else if (state.quarantine[queue]) decide_model = `MTM_DROP_ERROR;
      else if (state.free_entries < 1 ||
               (!owner_exists && (state.free_records < 1 || state.free_buffers < nbuf)))
        decide_model = `MTM_DROP_EXHAUSTED;
      else if (owner_exists && state.usage[queue] + nbuf <= state.reserved[queue] + scaled &&
               state.beam_usage[beam] + nbuf <= state.cap[beam])
        decide_model = ADMIT;
      else if (!owner_exists && nbuf <= unused) decide_model = ADMIT;
      else if (!owner_exists && state.usage[queue] + nbuf <= state.reserved[queue] + scaled &&
               state.beam_usage[beam] + nbuf <= state.cap[beam] && shared >= nbuf - unused)
        decide_model = ADMIT;
      else decide_model = `MTM_DROP_THRESHOLD;
      if (decide_model == ADMIT && wred.selected && !(wred.ecn && !pseudo && capable_now))
        decide_model = `MTM_DROP_WRED;
    end
  endfunction

  task automatic apply_admit(inout state_t state, input integer queue, input integer length,
                             input bit owner_exists);
    integer nbuf;
    begin
      nbuf = buffers_of(length);
      state.usage[queue] = state.usage[queue] + nbuf;
      state.beam_usage[queue>>CLASS_W] = state.beam_usage[queue>>CLASS_W] + nbuf;
      state.free_entries = state.free_entries - 1;
      if (!owner_exists) begin
        state.charged[queue] = state.charged[queue] + nbuf;
        state.free_buffers = state.free_buffers - nbuf;
        state.free_records = state.free_records - 1;
      end
    end
  endtask

  // Move every event taken before the limit into the base state
  task automatic settle(inout event_t list[$], input integer limit);
    begin
      while (list.size() != 0 && list[0].time_taken < limit) begin
        apply_event(base, list[0]);
        void'(list.pop_front());
      end
    end
  endtask

  task automatic settle_all();
    begin
      settle(releases, 32'h7fffffff);
      settle(entries, 32'h7fffffff);
      settle(flag_events, 32'h7fffffff);
      settle(host_events, 32'h7fffffff);
    end
  endtask

  function automatic integer count_before(input event_t list[$], input integer limit);
    integer index;
    begin
      count_before = 0;
      for (index = 0; index < list.size(); index = index + 1)
      if (list[index].time_taken <= limit) count_before = index + 1;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Packets in flight
  // ---------------------------------------------------------------------------

  typedef struct {
    integer seq;
    integer queue;
    integer length;
    integer color;
    bit policed;
    integer beats;
    bit must_admit;
    bit must_drop;
    integer time_taken;
    integer dropped;
    integer reason;
    bit mcast;
    integer group;
    integer version;
    integer ecn;
    bit capable;
    bit rewrite4;
    bit rewrite6;
    reg [127:0] first_data;
    integer copy_queue;
    bit copy_first;
    bit copy_last;
    bit pseudo;
    integer owner;
    integer mask;
    integer copies;
    bit marked;
  } packet_t;

  integer policed_per_mille = 5;
  integer long_beats = 0;
  bit line_rate_watch = 0;
  integer line_rate_cycles = 0;
  integer line_rate_idle = 0;
  bit release_watch = 0;
  integer release_last = 0;
  integer release_takes = 0;
  integer release_gaps = 0;
  integer release_slow = 0;
  packet_t header_queue[$];
  packet_t beat_queue[$];
  packet_t undecided[$];
  packet_t expected_pk[$];
  packet_t live[$];
  integer next_seq = 0;
  integer outcome_count[8];
  integer must_admit_seen = 0;
  integer candidates_max = 0;
  integer decisions = 0;

  integer mcast_percent = 0;
  integer mcast_groups = 1;
  integer ip_mix = 0;

  task automatic queue_packet(input integer queue, input integer length, input bit must_admit,
                              input bit must_drop);
    packet_t item;
    integer pick;
    begin
      item.seq = next_seq;
      item.queue = queue;
      item.length = length;
      item.color = $urandom_range(0, 2);
      item.policed = ($urandom_range(0, 999) < policed_per_mille);
      item.beats = (long_beats != 0) ? $urandom_range(6, 20) : $urandom_range(1, 3);
      item.must_admit = must_admit;
      item.must_drop = must_drop;
      item.dropped = 0;
      item.reason = 0;
      item.time_taken = 0;
      if (must_admit || must_drop) item.policed = 0;
      item.mcast = !must_admit && !must_drop && ($urandom_range(0, 99) < mcast_percent);
      item.group = $urandom_range(0, mcast_groups - 1);
      item.first_data = {32'(item.seq), $urandom, 32'd0, $urandom};
      item.version = 4;
      item.ecn = $urandom_range(0, 3);
      if (ip_mix != 0) begin
        pick = $urandom_range(0, 9);
        item.version = (pick < 4) ? 4 : (pick < 8) ? 6 : $urandom_range(0, 15);
      end
      item.first_data[7:4] = item.version;
      if (item.version == 6) item.first_data[13:12] = item.ecn;
      else item.first_data[9:8] = item.ecn;
      item.capable = (item.ecn != 0) && ((item.version == 4 && length >= 20) ||
                                         (item.version == 6 && length >= 40));
      item.rewrite4 = item.capable && item.version == 4 && item.ecn != 3;
      item.rewrite6 = item.capable && item.version == 6 && item.ecn != 3;
      next_seq = next_seq + 1;
      header_queue.push_back(item);
      beat_queue.push_back(item);
    end
  endtask

  bit short_lengths = 0;

  function automatic integer random_length();
    integer pick;
    begin
      pick = $urandom_range(0, 99);
      if (short_lengths) pick = pick % 50;
      if (pick < 35) random_length = $urandom_range(1, 256);
      else if (pick < 60) random_length = $urandom_range(257, 2048);
      else random_length = $urandom_range(2049, MAX_PKT);
    end
  endfunction

  // Judge one decision against every order the unit could have seen its events in
  task automatic resolve(input packet_t item);
    integer decision_time;
    integer release_count;
    integer entry_count;
    integer flag_count;
    integer host_count;
    integer release_index;
    integer flag_index;
    integer host_index;
    integer entry_choice;
    integer index;
    integer outcome;
    integer hardware;
    bit possible[8];
    integer candidates;
    integer queue;
    bit owner_exists;
    wred_t wred;
    integer nbuf;
    begin
      decision_time = item.time_taken;
      queue = item.copy_queue;
      owner_exists = !item.copy_first && pkt_owner_valid;
      wred = wred_check(queue, item.color);
      capable_now = item.capable;
      settle(releases, decision_time - APPLY_WINDOW);
      settle(entries, decision_time - APPLY_WINDOW);
      settle(flag_events, decision_time - APPLY_WINDOW);
      settle(host_events, decision_time - APPLY_WINDOW);
      release_count = count_before(releases, decision_time);
      entry_count = count_before(entries, decision_time);
      flag_count = count_before(flag_events, decision_time);
      host_count = count_before(host_events, decision_time);

      for (index = 0; index < 8; index = index + 1) possible[index] = 0;
      candidates = 0;
      for (release_index = 0; release_index <= release_count; release_index = release_index + 1)
      for (flag_index = 0; flag_index <= flag_count; flag_index = flag_index + 1)
      for (host_index = 0; host_index <= host_count; host_index = host_index + 1)
      for (entry_choice = 0; entry_choice < 2; entry_choice = entry_choice + 1) begin
        scratch = base;
        for (index = 0; index < release_index; index = index + 1)
        apply_event(scratch, releases[index]);
        for (index = 0; index < flag_index; index = index + 1)
        apply_event(scratch, flag_events[index]);
        for (index = 0; index < host_index; index = index + 1)
        apply_event(scratch, host_events[index]);
        if (entry_choice != 0) scratch.free_entries = scratch.free_entries + entry_count;
        outcome = decide_model(scratch, queue, item.length, item.policed, item.pseudo,
                               owner_exists, wred);
        possible[outcome] = 1;
        candidates = candidates + 1;
      end
      if (candidates > candidates_max) candidates_max = candidates;

      hardware = item.dropped ? item.reason : ADMIT;
      decisions = decisions + 1;
      outcome_count[hardware] = outcome_count[hardware] + 1;
      if (!possible[hardware]) begin
        fail($sformatf(
             "packet %0d copy to queue %0d, %0d bytes: unit gave %0d, model allows %b (usage %0d charged %0d R %0d shared %0d free %0d)",
             item.seq,
             queue,
             item.length,
             hardware,
             {
               possible[7],
               possible[6],
               possible[5],
               possible[4],
               possible[3],
               possible[2],
               possible[1],
               possible[0]
             },
             base.usage[queue],
             base.charged[queue],
             base.reserved[queue],
             shared_free_of(
                 base
             ),
             base.free_buffers
             ));
        $display("  unit: within %0d threshold %0d beam %0d shared %0d resources %0d, scaled %0d limit %0d usage+ %0d beam+ %0d cap %0d",
                 u_dut.u_accounts.chk_within_reg, u_dut.u_accounts.chk_threshold_reg,
                 u_dut.u_accounts.chk_beam_reg, u_dut.u_accounts.chk_shared_reg,
                 u_dut.u_accounts.s_resources_reg, u_dut.u_accounts.s_scaled_reg,
                 u_dut.u_accounts.c1_limit_reg, u_dut.u_accounts.c1_usage_plus_reg,
                 u_dut.u_accounts.c1_beam_plus_reg, u_dut.u_accounts.s_beam_cap_reg);
      end
      if (item.must_admit) begin
        must_admit_seen = must_admit_seen + 1;
        if (hardware != ADMIT)
          fail($sformatf(
               "packet %0d within the reservation of queue %0d was dropped (%0d)",
               item.seq,
               item.queue,
               hardware
               ));
      end
      if (item.must_drop && hardware == ADMIT)
        fail($sformatf(
             "packet %0d to queue %0d was admitted past an empty pool", item.seq, item.queue));
      copies_decided = copies_decided + 1;

      // The draw, the mark and the average follow the copy's outcome
      if (!item.pseudo && wred.in_range && (hardware == ADMIT || hardware == `MTM_DROP_WRED)) begin
        lfsr_state = lfsr_step(lfsr_state);
        draws_made = draws_made + 1;
      end
      if (hardware == `MTM_DROP_WRED) wred_drops = wred_drops + 1;
      if (hardware == ADMIT && wred.selected) marks_made = marks_made + 1;
      if (hardware == ADMIT && (u_dut.mark != wred.selected))
        fail($sformatf("packet %0d copy to queue %0d: mark %0d, expected %0d (level %0d, lfsr %h, unit below %0d above %0d select %0d product %0d draw %h)",
                       item.seq, queue, u_dut.mark, wred.selected, average[queue] >> 8, lfsr_state,
                       u_dut.w_below, u_dut.w_above, u_dut.w_select,
                       u_dut.u_copies.product_low_reg + (u_dut.u_copies.product_high_reg << 4),
                       u_dut.u_copies.draw));
      if (!item.pseudo) begin
        average[queue] = average[queue] + ((longint'(base.usage[queue]) * 256 - average[queue]) >>>
                                           wred_shift[profile_of[queue]]);
      end

      // Gather the packet
      if (item.copy_first) begin
        pkt_owner_valid = 0;
        pkt_mask = 0;
        pkt_copies = 0;
        pkt_marked = 0;
      end
      if (hardware == ADMIT) begin
        nbuf = buffers_of(item.length);
        apply_admit(base, queue, item.length, owner_exists);
        if (!owner_exists) pkt_owner = queue;
        pkt_owner_valid = 1;
        pkt_mask = pkt_mask | (1 << (queue >> CLASS_W));
        pkt_copies = pkt_copies + 1;
        pkt_marked = pkt_marked || wred.selected;
      end
      if (item.copy_last && pkt_owner_valid) begin
        item.owner = pkt_owner;
        item.mask = pkt_mask;
        item.copies = pkt_copies;
        item.marked = pkt_marked;
        expected_pk.push_back(item);
      end
    end
  endtask

  // The RFC 1624 update of the IPv4 checksum, with the whole equation
  function automatic reg [127:0] marked_beat(input reg [127:0] data, input bit ip4);
    reg [127:0] out;
    integer old_word;
    integer new_word;
    integer checksum;
    longint total;
    begin
      out = data;
      if (ip4) begin
        old_word = {data[7:0], data[15:8]};
        out[9:8] = 2'b11;
        new_word = {out[7:0], out[15:8]};
        checksum = {data[87:80], data[95:88]};
        total = (~checksum & 16'hFFFF) + (~old_word & 16'hFFFF) + new_word;
        while (total >> 16) total = (total & 16'hFFFF) + (total >> 16);
        checksum = ~total & 16'hFFFF;
        out[87:80] = checksum[15:8];
        out[95:88] = checksum[7:0];
      end else begin
        out[13:12] = 2'b11;
      end
      marked_beat = out;
    end
  endfunction

  // One copy per beam of the group in beam order, or one copy that stands for the
  // whole packet when it is policed or its group is empty
  task automatic expand(input packet_t packet);
    integer mask;
    integer beam;
    bit first;
    begin
      packet.pseudo = 0;
      packet.copy_first = 1;
      packet.copy_last = 1;
      packet.copy_queue = packet.queue;
      if (packet.policed) packet.pseudo = 1;
      else if (packet.mcast) begin
        mask = group_mask[packet.group] & ((1 << NB) - 1);
        if (mask == 0) packet.pseudo = 1;
        else begin
          first = 1;
          for (beam = 0; beam < NB; beam = beam + 1) begin
            if (mask[beam]) begin
              packet.copy_queue = (beam << CLASS_W) | (packet.queue & ((1 << CLASS_W) - 1));
              packet.copy_first = first;
              packet.copy_last = (mask >> (beam + 1)) == 0;
              undecided.push_back(packet);
              first = 0;
            end
          end
          return;
        end
      end
      undecided.push_back(packet);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus: intake side
  // ---------------------------------------------------------------------------

  bit hdr_taken = 0;
  bit ib_taken = 0;
  bit rl_taken = 0;
  bit host_taken = 0;
  integer hdr_gap_percent = 30;
  integer ib_gap_percent = 20;
  integer pk_ready_percent = 80;

  // Drive with blocking writes at the falling edge, and learn of handshakes from the
  // monitor, so that both simulators see the same order.
  initial begin : header_source
    packet_t item;
    integer  my_epoch;
    @(negedge clk);
    forever begin
      if (header_queue.size() == 0 || !init_done || $urandom_range(0, 99) < hdr_gap_percent) begin
        hdr_valid = 1'b0;
        @(negedge clk);
        continue;
      end
      item = header_queue[0];
      my_epoch = epoch;
      hdr_valid = 1'b1;
      hdr_queue = item.queue;
      hdr_beam = item.queue >> CLASS_W;
      hdr_length = item.length;
      hdr_color = item.color;
      hdr_policed = item.policed;
      hdr_mcast = item.mcast;
      hdr_group = item.group;
      hdr_ip_version = item.version;
      hdr_ecn = item.ecn;
      do @(negedge clk); while (!hdr_taken && epoch == my_epoch);
      hdr_valid = 1'b0;
      if (epoch == my_epoch) void'(header_queue.pop_front());
    end
  end

  initial begin : beat_source
    packet_t item;
    integer  beat;
    integer  my_epoch;
    @(negedge clk);
    forever begin
      if (beat_queue.size() == 0) begin
        ib_valid = 1'b0;
        @(negedge clk);
        continue;
      end
      item = beat_queue[0];
      my_epoch = epoch;
      for (beat = 0; beat < item.beats && epoch == my_epoch; beat = beat + 1) begin
        while ($urandom_range(
            0, 99
        ) < ib_gap_percent) begin
          ib_valid = 1'b0;
          @(negedge clk);
        end
        if (epoch != my_epoch) break;
        ib_valid = 1'b1;
        ib_data = (beat == 0) ? item.first_data : {32'(item.seq), $urandom, 32'(beat), $urandom};
        ib_keep = (beat == item.beats - 1) ? {KEEP_W{1'b1}} >> $urandom_range(0, 15) : '1;
        ib_last = (beat == item.beats - 1);
        ib_len_error = (beat == item.beats - 1) && ($urandom_range(0, 9) == 0);
        do @(negedge clk); while (!ib_taken && epoch == my_epoch);
        ib_valid = 1'b0;
      end
      if (epoch == my_epoch) void'(beat_queue.pop_front());
    end
  end

  always @(negedge clk) pk_ready <= ($urandom_range(0, 99) < pk_ready_percent);

  // ---------------------------------------------------------------------------
  // Stimulus: releases, entry returns and flags
  // ---------------------------------------------------------------------------

  integer release_percent = 12;
  integer entry_due[$];
  bit flags_busy = 0;

  integer pairs_sent = 0;
  packet_t copy_releases[$];
  integer copy_release_beam = 0;

  initial begin : release_agent
    packet_t item;
    integer  partner;
    integer  index;
    integer  pick;
    integer  mode;
    integer  my_epoch;
    forever begin
      @(negedge clk);
      rl_valid = 1'b0;
      if (copy_releases.size() != 0 && $urandom_range(0, 99) < release_percent) begin
        // End the copies of a multicast packet in beam order, the last one freeing it
        item = copy_releases[0];
        my_epoch = epoch;
        while (!item.mask[copy_release_beam]) copy_release_beam = copy_release_beam + 1;
        rl_queue = (copy_release_beam << CLASS_W) | (item.owner & ((1 << CLASS_W) - 1));
        rl_owner = item.owner;
        rl_length = item.length;
        rl_copy = 1'b1;
        rl_entry = 1'b0;
        rl_free = (item.mask >> (copy_release_beam + 1)) == 0;
        entry_due.push_back(cycle + $urandom_range(0, 30));
        rl_valid = 1'b1;
        do @(negedge clk); while (!rl_taken && epoch == my_epoch);
        rl_valid = 1'b0;
        if (epoch == my_epoch) begin
          copy_release_beam = copy_release_beam + 1;
          if (rl_free) begin
            void'(copy_releases.pop_front());
            copy_release_beam = 0;
          end
        end
        continue;
      end
      if (live.size() == 0 || $urandom_range(0, 99) >= release_percent) continue;
      pick = $urandom_range(0, live.size() - 1);
      item = live[pick];
      live.delete(pick);
      my_epoch = epoch;
      mode = $urandom_range(0, 99);
      rl_queue = item.queue;
      rl_owner = item.queue;
      rl_length = item.length;
      partner = -1;
      for (index = 0; index < live.size() && partner < 0; index = index + 1)
      if (live[index].reason == 0 && live[index].queue != item.queue && buffers_of(
              live[index].length
          ) == buffers_of(
              item.length
          ))
        partner = index;
      if (item.reason == 1 && partner >= 0 && mode < 50) begin
        // Free this record in the same transfer as another packet's copy end, so that
        // the two halves fall on different queue words
        rl_queue = live[partner].queue;
        rl_copy = 1'b1;
        rl_entry = 1'b0;
        rl_free = 1'b1;
        live[partner].reason = 1;
        entry_due.push_back(cycle + $urandom_range(0, 30));
        pairs_sent = pairs_sent + 1;
      end else if (item.reason == 1) begin
        // Second half of a split release: the record is freed
        rl_copy  = 1'b0;
        rl_entry = 1'b0;
        rl_free  = 1'b1;
      end else if (mode < 15) begin
        // Abandoned in enq before it was queued
        rl_copy  = 1'b1;
        rl_entry = 1'b1;
        rl_free  = 1'b1;
      end else if (mode < 30) begin
        // Copy ends now, record freed by a later transfer
        rl_copy = 1'b1;
        rl_entry = 1'b0;
        rl_free = 1'b0;
        item.reason = 1;
        live.push_back(item);
        entry_due.push_back(cycle + $urandom_range(0, 30));
      end else begin
        rl_copy  = 1'b1;
        rl_entry = 1'b0;
        rl_free  = 1'b1;
        entry_due.push_back(cycle + $urandom_range(0, 30));
      end
      rl_valid = 1'b1;
      do @(negedge clk); while (!rl_taken && epoch == my_epoch);
      rl_valid = 1'b0;
    end
  end

  // Return entries from the pops, at most one a cycle
  always @(negedge clk) begin
    entry_free = 1'b0;
    if (entry_due.size() != 0 && entry_due[0] <= cycle && rst_n && !dp_rst) begin
      entry_free = 1'b1;
      void'(entry_due.pop_front());
    end
  end

  task automatic send_flags(input integer queue, input bit flush, input bit quarantine);
    begin
      @(negedge clk);
      while (!qf_room) @(negedge clk);
      qf_valid = 1'b1;
      qf_queue = queue;
      qf_flush = flush;
      qf_quarantine = quarantine;
      @(negedge clk);
      qf_valid = 1'b0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus: host table access
  // ---------------------------------------------------------------------------

  integer host_checks = 0;
  integer host_busy_seen = 0;
  integer host_rsp_code_seen;
  reg [63:0] host_rsp_data_seen;
  bit host_rsp_seen = 0;
  integer host_time;

  task automatic host_access(input integer table_id, input integer op, input integer field,
                             input integer index, input longint data, output integer code,
                             output longint result);
    integer my_epoch;
    begin
      @(negedge clk);
      my_epoch = epoch;
      host_req_valid = 1'b1;
      host_req_table = table_id;
      host_req_op = op;
      host_req_field = field;
      host_req_index = index;
      host_req_data = data;
      host_rsp_seen = 0;
      do @(negedge clk); while (!host_taken);
      host_req_valid = 1'b0;
      while (!host_rsp_seen) @(negedge clk);
      code = host_rsp_code_seen;
      result = host_rsp_data_seen;
      host_checks = host_checks + 1;
    end
  endtask

  function automatic integer saturate(input longint value);
    saturate = (value > TOTAL_BUFFERS) ? TOTAL_BUFFERS : value;
  endfunction

  function automatic integer reserved_sum_without(input integer queue);
    integer index;
    begin
      reserved_sum_without = 0;
      for (index = 0; index < NQ; index = index + 1)
      if (index != queue) reserved_sum_without = reserved_sum_without + base.reserved[index];
      for (index = 0; index < host_events.size(); index = index + 1)
      if (host_events[index].kind == EV_RESERVED && host_events[index].queue != queue)
        reserved_sum_without = reserved_sum_without + host_events[index].value -
              base.reserved[host_events[index].queue];
    end
  endfunction

  task automatic write_reserved(input integer queue, input integer value);
    integer code;
    integer my_epoch;
    longint result;
    begin
      my_epoch = epoch;
      host_access(`MTM_TBL_ADMIT_QUEUE, `MTM_OP_WRITE, `MTM_FLD_AQ_RESERVED, queue, value, code,
                  result);
      if (code != `MTM_RC_OK && !(code == `MTM_RC_BUSY && epoch != my_epoch))
        fail($sformatf("reserved write to queue %0d returned %0d", queue, code));
    end
  endtask

  task automatic write_cap(input integer beam, input longint value);
    integer code;
    integer my_epoch;
    longint result;
    begin
      my_epoch = epoch;
      host_access(`MTM_TBL_BEAM_CAP, `MTM_OP_WRITE, `MTM_FLD_BC_CAP, beam, value, code, result);
      if (code != `MTM_RC_OK && !(code == `MTM_RC_BUSY && epoch != my_epoch))
        fail($sformatf("cap write to beam %0d returned %0d", beam, code));
    end
  endtask

  task automatic expect_host(input integer table_id, input integer op, input integer field,
                             input integer index, input longint data, input integer code,
                             input longint value, input bit check_value);
    integer got_code;
    longint got_value;
    begin
      host_access(table_id, op, field, index, data, got_code, got_value);
      if (got_code != code)
        fail($sformatf(
             "host table %0d op %0d field %0d index %0d: code %0d, expected %0d",
             table_id,
             op,
             field,
             index,
             got_code,
             code
             ));
      else if (check_value && got_value != value)
        fail($sformatf(
             "host table %0d field %0d index %0d: read %0d, expected %0d",
             table_id,
             field,
             index,
             got_value,
             value
             ));
    end
  endtask

  // Random host writes that keep the reservations within the pool
  task automatic random_host_write();
    integer queue;
    integer value;
    integer room;
    begin
      if ($urandom_range(0, 2) == 0) begin
        write_cap($urandom_range(0, NB - 1), ($urandom_range(0, 5
                  ) == 0) ? 64'hffff_ffff_ffff : $urandom_range(TOTAL_BUFFERS / 8, TOTAL_BUFFERS));
      end else begin
        queue = $urandom_range(0, NQ - 1);
        room  = TOTAL_BUFFERS - reserved_sum_without(queue);
        value = $urandom_range(0, (room < TOTAL_BUFFERS / 4) ? room : TOTAL_BUFFERS / 4);
        write_reserved(queue, value);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Monitor
  // ---------------------------------------------------------------------------

  typedef struct {
    integer seq;
    integer beat;
    bit first;
    bit last;
    integer owner;
    integer class_id;
    integer mask;
    integer copies;
    integer length;
    integer color;
    bit marked;
    reg [127:0] data;
  } beat_t;

  beat_t observed_pk[$];
  beat_t beat_seen;
  packet_t pk_current;
  bit pk_inside = 0;
  integer pk_beat = 0;
  integer packets_out = 0;
  integer line_rate_start = 0;
  integer drops_seen = 0;
  bit drop_due = 0;
  integer drop_due_reason = 0;
  integer host_request_time = 0;
  reg [`MTM_OP_W-1:0] host_request_op;
  reg [`MTM_TABLE_W-1:0] host_request_table;
  reg [`MTM_FIELD_W-1:0] host_request_field;
  reg [15:0] host_request_index;
  reg [63:0] host_request_data;

  always @(posedge clk) begin
    event_t item;
    packet_t packet;
    integer index;
    bit matched;

    cycle = cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: %0d cycles", cycle);
      $display("TEST FAILED");
      $finish;
    end
    hdr_taken  = hdr_valid && hdr_ready && rst_n && !dp_rst;
    ib_taken   = ib_valid && ib_ready && rst_n && !dp_rst;
    rl_taken   = rl_valid && rl_ready && rst_n && !dp_rst;
    host_taken = host_req_valid && host_req_ready;

    if (rst_n && !dp_rst) begin
      // Headers taken
      if (hdr_taken) begin
        packet = header_queue[0];
        expand(packet);
      end

      // A drop pulse and a statistics event follow each dropped copy by one cycle
      if (drop_valid != drop_due || (drop_valid && drop_reason != drop_due_reason))
        fail($sformatf("drop pulse %0d (reason %0d), expected %0d (reason %0d)", drop_valid,
                       drop_reason, drop_due, drop_due_reason));
      if (ev_valid != (drop_due && drop_due_reason != `MTM_DROP_POLICED) ||
          (ev_valid && (ev_kind != `MTM_EV_DROP || ev_reason != drop_due_reason)))
        fail("statistics event does not follow the drop");
      if (drop_valid) drops_seen = drops_seen + 1;
      drop_due = 0;

      // Judge each decision as the unit makes it, in header order
      if (u_dut.decide) begin
        if (undecided.size() == 0) fail("decision with no header open");
        else begin
          packet = undecided.pop_front();
          packet.time_taken = cycle;
          packet.dropped = !u_dut.admit;
          packet.reason = u_dut.reason;
          drop_due = !u_dut.admit;
          drop_due_reason = u_dut.reason;
          resolve(packet);
        end
      end

      // At line rate, pk_* must not idle while later packets are on their way
      if (line_rate_watch && packets_out > line_rate_start && beat_queue.size() > 2) begin
        line_rate_cycles = line_rate_cycles + 1;
        if (!pk_valid) line_rate_idle = line_rate_idle + 1;
      end

      // Admitted beats, matched once their decision has been judged
      if (pk_valid && pk_ready) begin
        beat_seen.seq = pk_data[127:96];
        beat_seen.marked = pk_marked;
        beat_seen.data = pk_data;
        beat_seen.beat = pk_data[63:32];
        beat_seen.first = pk_first;
        beat_seen.last = pk_last;
        beat_seen.owner = pk_owner;
        beat_seen.class_id = pk_class;
        beat_seen.mask = pk_copy_mask;
        beat_seen.copies = pk_copies;
        beat_seen.length = pk_length;
        beat_seen.color = pk_color;
        observed_pk.push_back(beat_seen);
      end
      while (observed_pk.size() != 0 && (pk_inside || expected_pk.size() != 0)) begin
        beat_seen = observed_pk.pop_front();
        if (!pk_inside) begin
          pk_current = expected_pk.pop_front();
          pk_beat = 0;
        end
        if (beat_seen.seq != pk_current.seq || beat_seen.beat != pk_beat)
          fail($sformatf(
               "pk beat %0d of packet %0d, expected beat %0d of packet %0d",
               beat_seen.beat,
               beat_seen.seq,
               pk_beat,
               pk_current.seq
               ));
        if (beat_seen.first != !pk_inside) fail("pk_first wrong");
        if (beat_seen.last != (pk_beat == pk_current.beats - 1)) fail("pk_last wrong");
        if (beat_seen.owner != pk_current.owner ||
            beat_seen.class_id != (pk_current.owner & ((1 << CLASS_W) - 1)) ||
            beat_seen.mask != pk_current.mask || beat_seen.copies != pk_current.copies ||
            beat_seen.length != pk_current.length || beat_seen.color != pk_current.color ||
            beat_seen.marked != pk_current.marked)
          fail($sformatf("descriptor of packet %0d wrong: owner %0d mask %h copies %0d marked %0d",
                         pk_current.seq, beat_seen.owner, beat_seen.mask, beat_seen.copies,
                         beat_seen.marked));
        if (!pk_inside && beat_seen.data != ((pk_current.marked &&
            (pk_current.rewrite4 || pk_current.rewrite6)) ?
            marked_beat(pk_current.first_data, pk_current.rewrite4) : pk_current.first_data))
          fail($sformatf("first beat of packet %0d: %h", pk_current.seq, beat_seen.data));
        pk_beat   = pk_beat + 1;
        pk_inside = !beat_seen.last;
        if (beat_seen.last) begin
          packets_out = packets_out + 1;
          pk_current.reason = 0;
          if (pk_current.copies == 1) begin
            pk_current.queue = pk_current.owner;
            live.push_back(pk_current);
          end else begin
            copy_releases.push_back(pk_current);
          end
        end
      end

      // Count release transfers that missed their frame. The first one can arrive in
      // any cycle of a frame and wait for the next, so its gap is left out.
      if (release_watch && rl_taken) begin
        release_takes = release_takes + 1;
        if (release_takes > 2) begin
          release_gaps = release_gaps + 1;
          if (cycle - release_last > 6) begin
            release_slow = release_slow + 1;
            $display("  release taken %0d cycles after the previous one (queue %0d, owner %0d)",
                     cycle - release_last, rl_queue, rl_owner);
          end
        end
        release_last = cycle;
      end

      // Events that change the buffer state
      if (rl_taken) begin
        item.kind = EV_RELEASE;
        item.time_taken = cycle;
        item.queue = rl_queue;
        item.owner = rl_owner;
        item.nbuf = buffers_of(rl_length);
        item.copy = rl_copy;
        item.entry = rl_entry;
        item.free = rl_free;
        releases.push_back(item);
      end
      if (entry_free) begin
        item.kind = EV_ENTRY;
        item.time_taken = cycle;
        entries.push_back(item);
      end
      if (qf_valid) begin
        item.kind = EV_FLAGS;
        item.time_taken = cycle;
        item.queue = qf_queue;
        item.flush = qf_flush;
        item.quarantine = qf_quarantine;
        flag_events.push_back(item);
      end
    end

    // Host requests and answers
    if (host_taken) begin
      host_request_time = cycle;
      host_request_op = host_req_op;
      host_request_table = host_req_table;
      host_request_field = host_req_field;
      host_request_index = host_req_index;
      host_request_data = host_req_data;
    end
    if (host_rsp_valid) begin
      host_rsp_seen = 1;
      host_rsp_code_seen = host_rsp_code;
      host_rsp_data_seen = host_rsp_data;
      if (host_rsp_code == `MTM_RC_BUSY) host_busy_seen = host_busy_seen + 1;
      if (host_rsp_code == `MTM_RC_OK && host_request_op == `MTM_OP_WRITE && !dp_rst &&
          ((host_request_table == `MTM_TBL_ADMIT_QUEUE &&
            host_request_field == `MTM_FLD_AQ_RESERVED) ||
           host_request_table == `MTM_TBL_BEAM_CAP)) begin
        item.time_taken = host_request_time;
        item.queue = host_request_index;
        item.value = saturate(host_request_data);
        item.kind = (host_request_table == `MTM_TBL_ADMIT_QUEUE) ? EV_RESERVED : EV_CAP;
        host_events.push_back(item);
      end
    end

    // Both resets clear the datapath state, and a full reset the tables too
    if (!rst_n || dp_rst) begin
      epoch = epoch + 1;
      settle(host_events, 32'h7fffffff);
      reset_state(!rst_n);
      releases.delete();
      entries.delete();
      flag_events.delete();
      undecided.delete();
      expected_pk.delete();
      observed_pk.delete();
      header_queue.delete();
      beat_queue.delete();
      live.delete();
      copy_releases.delete();
      copy_release_beam = 0;
      entry_due.delete();
      pk_inside = 0;
      drop_due = 0;
    end
  end

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------

  task automatic wait_idle();
    integer waited;
    begin
      waited = 0;
      while ((header_queue.size() != 0 || beat_queue.size() != 0 || undecided.size() != 0 ||
              expected_pk.size() != 0 || observed_pk.size() != 0 || pk_inside) &&
             waited < 500000) begin
        @(negedge clk);
        waited = waited + 1;
      end
      if (waited >= 500000) fail("traffic did not drain");
      repeat (APPLY_WINDOW) @(negedge clk);
    end
  endtask

  task automatic release_everything();
    integer saved;
    integer waited;
    begin
      saved = release_percent;
      release_percent = 100;
      waited = 0;
      while ((live.size() != 0 || copy_releases.size() != 0 || rl_valid || entry_due.size() != 0) &&
             waited < 500000) begin
        @(negedge clk);
        waited = waited + 1;
      end
      repeat (APPLY_WINDOW) @(negedge clk);
      release_percent = saved;
    end
  endtask

  // Settings of groups and WRED, written while no copy is being decided
  task automatic host_ok(input integer table_id, input integer field, input integer index,
                         input longint value);
    integer code;
    longint result;
    begin
      host_access(table_id, `MTM_OP_WRITE, field, index, value, code, result);
      if (code != `MTM_RC_OK)
        fail($sformatf("write of table %0d field %0d index %0d returned %0d", table_id, field,
                       index, code));
    end
  endtask

  task automatic write_group(input integer group, input integer mask);
    begin
      host_ok(`MTM_TBL_GROUP, `MTM_FLD_GR_MASK, group, mask);
      group_mask[group] = mask;
    end
  endtask

  task automatic write_profile_of(input integer queue, input integer set);
    begin
      host_ok(`MTM_TBL_ADMIT_QUEUE, `MTM_FLD_AQ_PROFILE, queue, set);
      profile_of[queue] = set & 15;
    end
  endtask

  task automatic write_wred(input integer set, input integer color, input integer minimum,
                            input integer maximum, input integer slope, input integer ecn);
    begin
      host_ok(`MTM_TBL_WRED, 4 * color + `MTM_FLD_WR_MIN, set, minimum);
      host_ok(`MTM_TBL_WRED, 4 * color + `MTM_FLD_WR_MAX, set, maximum);
      host_ok(`MTM_TBL_WRED, 4 * color + `MTM_FLD_WR_SLOPE, set, slope);
      host_ok(`MTM_TBL_WRED, 4 * color + `MTM_FLD_WR_ECN, set, ecn);
      wred_min[set][color] = (minimum > 32768) ? 32768 : minimum;
      wred_max[set][color] = (maximum > 32768) ? 32768 : maximum;
      wred_slope[set][color] = slope & 16'hFFFF;
      wred_ecn[set][color] = ecn & 1;
    end
  endtask

  task automatic write_shift(input integer set, input integer shift);
    begin
      host_ok(`MTM_TBL_WRED, `MTM_FLD_WR_SHIFT, set, shift);
      wred_shift[set] = shift & 15;
    end
  endtask

  task automatic load_seed(input integer seed);
    begin
      @(negedge clk);
      cfg_lfsr_seed = seed;
      lfsr_load = 1'b1;
      @(negedge clk);
      lfsr_load = 1'b0;
      lfsr_state = (seed == 0) ? 1 : seed;
    end
  endtask

  // Read the group, WRED and average fields back
  task automatic check_wred_tables(input string when, input bit check_average);
    integer index;
    integer color;
    begin
      for (index = 0; index < 8; index = index + 1)
      expect_host(`MTM_TBL_GROUP, `MTM_OP_READ, `MTM_FLD_GR_MASK, index, 0, `MTM_RC_OK,
                  group_mask[index], 1);
      for (index = 0; index < 16; index = index + 1) begin
        for (color = 0; color < 3; color = color + 1) begin
          expect_host(`MTM_TBL_WRED, `MTM_OP_READ, 4 * color + `MTM_FLD_WR_MIN, index, 0,
                      `MTM_RC_OK, wred_min[index][color], 1);
          expect_host(`MTM_TBL_WRED, `MTM_OP_READ, 4 * color + `MTM_FLD_WR_MAX, index, 0,
                      `MTM_RC_OK, wred_max[index][color], 1);
          expect_host(`MTM_TBL_WRED, `MTM_OP_READ, 4 * color + `MTM_FLD_WR_SLOPE, index, 0,
                      `MTM_RC_OK, wred_slope[index][color], 1);
          expect_host(`MTM_TBL_WRED, `MTM_OP_READ, 4 * color + `MTM_FLD_WR_ECN, index, 0,
                      `MTM_RC_OK, wred_ecn[index][color], 1);
        end
        expect_host(`MTM_TBL_WRED, `MTM_OP_READ, `MTM_FLD_WR_SHIFT, index, 0, `MTM_RC_OK,
                    wred_shift[index], 1);
      end
      for (index = 0; index < NQ; index = index + 1) begin
        expect_host(`MTM_TBL_ADMIT_QUEUE, `MTM_OP_READ, `MTM_FLD_AQ_PROFILE, index, 0, `MTM_RC_OK,
                    profile_of[index], 1);
        expect_host(`MTM_TBL_ADMIT_QUEUE, `MTM_OP_READ, `MTM_FLD_AQ_AVERAGE, index, 0, `MTM_RC_OK,
                    average[index], check_average);
      end
      if (u_dut.u_copies.u_lfsr.state_reg != lfsr_state)
        fail($sformatf("LFSR at %h, replay at %h", u_dut.u_copies.u_lfsr.state_reg, lfsr_state));
      $display("%s: groups, profiles, averages and LFSR match (%0d draws)", when, draws_made);
    end
  endtask

  // Read every table entry and compare with the model
  task automatic check_tables(input string when);
    integer index;
    begin
      settle_all();
      for (index = 0; index < NQ; index = index + 1) begin
        expect_host(`MTM_TBL_ADMIT_QUEUE, `MTM_OP_READ, `MTM_FLD_AQ_RESERVED, index, 0, `MTM_RC_OK,
                    base.reserved[index], 1);
        expect_host(`MTM_TBL_ADMIT_QUEUE, `MTM_OP_READ, `MTM_FLD_AQ_USAGE, index, 0, `MTM_RC_OK,
                    base.usage[index], 1);
        expect_host(`MTM_TBL_ADMIT_QUEUE, `MTM_OP_READ, `MTM_FLD_AQ_CHARGED, index, 0, `MTM_RC_OK,
                    base.charged[index], 1);
      end
      for (index = 0; index < NB; index = index + 1) begin
        expect_host(`MTM_TBL_BEAM_CAP, `MTM_OP_READ, `MTM_FLD_BC_CAP, index, 0, `MTM_RC_OK,
                    base.cap[index], 1);
        expect_host(`MTM_TBL_BEAM_CAP, `MTM_OP_READ, `MTM_FLD_BC_USAGE, index, 0, `MTM_RC_OK,
                    base.beam_usage[index], 1);
      end
      $display("%s: tables match the model (%0d host accesses so far)", when, host_checks);
    end
  endtask

  task automatic wait_init();
    begin
      while (!init_done) @(negedge clk);
      repeat (2) @(negedge clk);
    end
  endtask

  task automatic random_traffic(input integer count, input integer hot_queues);
    integer index;
    integer queue;
    begin
      for (index = 0; index < count; index = index + 1) begin
        while (header_queue.size() > 4) @(negedge clk);
        queue = (hot_queues != 0) ? $urandom_range(0, hot_queues - 1) : $urandom_range(0, NQ - 1);
        queue_packet(queue, random_length(), 0, 0);
        if (index % 1000 == 999)
          $display("  %0d packets queued, %0d decided", index + 1, decisions);
      end
    end
  endtask

  integer index;
  integer queue_a;
  integer queue_b;
  integer queue_c;
  integer code;
  longint result;
  integer used_a;
  integer used_b;
  integer chunk;
  integer length;
  integer flushed;
  bit traffic_done;

  initial begin
    for (index = 0; index < 8; index = index + 1) outcome_count[index] = 0;
    reset_state(1);
    $display("admit test: %0d queues, %0d beams, %0d buffers, %0d records, %0d entries", NQ, NB,
             TOTAL_BUFFERS, TOTAL_RECORDS, TOTAL_ENTRIES);

    // Commands during initialization are answered BUSY
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    expect_host(`MTM_TBL_ADMIT_QUEUE, `MTM_OP_READ, `MTM_FLD_AQ_USAGE, 0, 0, `MTM_RC_BUSY, 0, 0);
    wait_init();
    check_tables("after reset");

    // Phase 1: return codes
    $display("phase 1: host return codes");
    expect_host(0, `MTM_OP_READ, 0, 0, 0, `MTM_RC_BAD_TABLE, 0, 0);
    expect_host(`MTM_TBL_QUEUE_STATE, `MTM_OP_READ, 0, 0, 0, `MTM_RC_BAD_TABLE, 0, 0);
    expect_host(`MTM_TBL_ADMIT_QUEUE, `MTM_OP_FLUSH, 0, 0, 0, `MTM_RC_BAD_OP, 0, 0);
    expect_host(`MTM_TBL_BEAM_CAP, 4'd7, 0, 0, 0, `MTM_RC_BAD_OP, 0, 0);
    expect_host(`MTM_TBL_ADMIT_QUEUE, `MTM_OP_READ, 5, 0, 0, `MTM_RC_BAD_FIELD, 0, 0);
    expect_host(`MTM_TBL_BEAM_CAP, `MTM_OP_READ, 2, 0, 0, `MTM_RC_BAD_FIELD, 0, 0);
    expect_host(`MTM_TBL_ADMIT_QUEUE, `MTM_OP_WRITE, `MTM_FLD_AQ_USAGE, 0, 5, `MTM_RC_BAD_FIELD, 0,
                0);
    expect_host(`MTM_TBL_BEAM_CAP, `MTM_OP_WRITE, `MTM_FLD_BC_USAGE, 0, 5, `MTM_RC_BAD_FIELD, 0, 0);
    expect_host(`MTM_TBL_ADMIT_QUEUE, `MTM_OP_READ, 0, NQ, 0, `MTM_RC_BAD_INDEX, 0, 0);
    expect_host(`MTM_TBL_BEAM_CAP, `MTM_OP_READ, 0, NB, 0, `MTM_RC_BAD_INDEX, 0, 0);
    expect_host(`MTM_TBL_BEAM_CAP, `MTM_OP_WRITE, `MTM_FLD_BC_CAP, 0, 64'h1_0000_0005, `MTM_RC_OK,
                0, 0);
    expect_host(`MTM_TBL_BEAM_CAP, `MTM_OP_READ, `MTM_FLD_BC_CAP, 0, 0, `MTM_RC_OK, TOTAL_BUFFERS,
                1);
    write_reserved(1, 100000);
    expect_host(`MTM_TBL_ADMIT_QUEUE, `MTM_OP_READ, `MTM_FLD_AQ_RESERVED, 1, 0, `MTM_RC_OK,
                TOTAL_BUFFERS, 1);
    write_reserved(1, 0);
    expect_host(`MTM_TBL_GROUP, `MTM_OP_READ, 0, 256, 0, `MTM_RC_BAD_INDEX, 0, 0);
    expect_host(`MTM_TBL_GROUP, `MTM_OP_READ, 1, 0, 0, `MTM_RC_BAD_FIELD, 0, 0);
    expect_host(`MTM_TBL_WRED, `MTM_OP_READ, 0, 16, 0, `MTM_RC_BAD_INDEX, 0, 0);
    expect_host(`MTM_TBL_WRED, `MTM_OP_READ, 13, 0, 0, `MTM_RC_BAD_FIELD, 0, 0);
    expect_host(`MTM_TBL_WRED, `MTM_OP_FLUSH, 0, 0, 0, `MTM_RC_BAD_OP, 0, 0);
    expect_host(`MTM_TBL_ADMIT_QUEUE, `MTM_OP_WRITE, `MTM_FLD_AQ_AVERAGE, 0, 5, `MTM_RC_BAD_FIELD,
                0, 0);
    write_wred(2, 1, 70000, 40000, 32'h1_2345, 3);
    check_wred_tables("after reset", 1);
    write_wred(2, 1, 32768, 32768, 0, 0);

    // Flag changes and host requests that want the same engine slot
    for (index = 0; index < 24; index = index + 1) begin
      fork
        begin
          repeat (index % 7) @(negedge clk);
          send_flags(index % NQ, 0, 0);
        end
        expect_host(`MTM_TBL_ADMIT_QUEUE, `MTM_OP_READ, `MTM_FLD_AQ_RESERVED, index % NQ, 0,
                    `MTM_RC_OK, 0, 1);
      join
    end
    settle_all();

    // Phase 2: random arrivals and releases with host writes in between
    $display("phase 2: %0d random packets with releases and host writes", RANDOM_PACKETS);
    traffic_done = 0;
    fork
      begin
        random_traffic(RANDOM_PACKETS, 0);
        traffic_done = 1;
      end
      begin
        while (!traffic_done) begin
          repeat ($urandom_range(50, 400)) @(negedge clk);
          random_host_write();
          if ($urandom_range(0, 9) == 0) release_percent = $urandom_range(0, 3) == 0 ? 1 : 25;
          if ($urandom_range(0, 7) == 0) pk_ready_percent = $urandom_range(20, 100);
        end
      end
      begin
        while (!traffic_done) begin
          repeat ($urandom_range(500, 3000)) @(negedge clk);
          index = $urandom_range(0, NQ - 1);
          send_flags(index, $urandom_range(0, 1), $urandom_range(0, 2) == 0);
          repeat ($urandom_range(100, 1000)) @(negedge clk);
          send_flags(index, 0, 0);
        end
      end
    join
    release_percent  = 12;
    pk_ready_percent = 80;
    wait_idle();
    release_everything();
    check_tables("phase 2");

    // Phase 3: alpha settings on a hot queue set
    $display("phase 3: alpha from 1/64 to 8 and beyond");
    for (index = 0; index < 16; index = index + 1) begin
      wait_idle();
      alpha_k = index;
      cfg_alpha = index;
      release_percent = 4;
      random_traffic(60, 4);
      wait_idle();
      release_everything();
    end
    alpha_k   = 6;
    cfg_alpha = 6;
    check_tables("phase 3");

    // A beam filled exactly to its cap, then one packet past it
    $display("phase 3: beam cap boundary");
    for (index = 0; index < NQ; index = index + 1) write_reserved(index, 0);
    write_cap(NB - 1, 10);
    release_percent = 0;
    queue_packet(NQ - 1, 5 * 256, 1, 0);
    queue_packet(NQ - 1, 4 * 256 + 1, 1, 0);
    queue_packet(NQ - 2, 1, 0, 1);
    wait_idle();
    release_everything();
    write_cap(NB - 1, TOTAL_BUFFERS);

    // Phase 4: pool exhausted down to two reservations (design review DR-4)
    $display("phase 4: two queues within reservation, pool near exhaustion");
    queue_a = 1;
    queue_b = NQ / 2 + 1;
    queue_c = NQ - 1;
    for (index = 0; index < NQ; index = index + 1) write_reserved(index, 0);
    for (index = 0; index < NB; index = index + 1) write_cap(index, TOTAL_BUFFERS);
    write_reserved(queue_a, TOTAL_BUFFERS / 4);
    write_reserved(queue_b, TOTAL_BUFFERS / 4);
    alpha_k = 9;
    cfg_alpha = 9;
    release_percent = 0;
    for (index = 0; index < 3 * TOTAL_BUFFERS / 36 + 4; index = index + 1) begin
      queue_c = (index * 7 + 2) % NQ;
      if (queue_c == queue_a || queue_c == queue_b) queue_c = NQ - 1;
      while (header_queue.size() > 4) @(negedge clk);
      queue_packet(queue_c, MAX_PKT, 0, 0);
    end
    wait_idle();
    settle_all();
    $display("  pool filled: shared_free %0d, free %0d", shared_free_of(base), base.free_buffers);

    used_a = 0;
    used_b = 0;
    index  = 0;
    chunk  = (TOTAL_BUFFERS / 16 > 9) ? 9 : TOTAL_BUFFERS / 16;
    while (used_a + chunk <= TOTAL_BUFFERS / 4 && base.free_records > 4 && base.free_entries > 4)
    begin
      length = $urandom_range(1, chunk * 256);
      queue_packet(queue_a, length, 1, 0);
      used_a = used_a + buffers_of(length);
      length = $urandom_range(1, chunk * 256);
      if (used_b + buffers_of(length) <= TOTAL_BUFFERS / 4) begin
        queue_packet(queue_b, length, 1, 0);
        used_b = used_b + buffers_of(length);
      end
      wait_idle();

      // Halfway, abort one packet as a read error would, and refill the pool. The
      // aborted packet can belong to either queue, so take their use from the model.
      if (index == 0 && used_a >= TOTAL_BUFFERS / 8) begin
        index = live.size();
        release_percent = 100;
        while (live.size() >= index) @(negedge clk);
        release_percent = 0;
        repeat (APPLY_WINDOW) @(negedge clk);
        repeat (2) queue_packet(NQ - 1, MAX_PKT, 0, 0);
        wait_idle();
        settle_all();
        used_a = base.charged[queue_a];
        used_b = base.charged[queue_b];
        index  = 1;
      end
    end
    settle_all();
    if (shared_free_of(base) < 8 && TOTAL_BUFFERS / 4 - used_a < 8)
      queue_packet(queue_a, 16 * 256, 0, 1);
    settle_all();
    $display("  pool after the reservations: shared_free %0d, free %0d", shared_free_of(base),
             base.free_buffers);
    wait_idle();
    $display("  queue %0d took %0d buffers and queue %0d took %0d within reservation", queue_a,
             used_a, queue_b, used_b);
    release_everything();
    alpha_k   = 6;
    cfg_alpha = 6;
    check_tables("phase 4");

    // Phase 5: records and entries run out before buffers
    $display("phase 5: record and entry pools exhausted");
    for (index = 0; index < NQ; index = index + 1) write_reserved(index, 0);
    alpha_k = 9;
    cfg_alpha = 9;
    release_percent = 0;
    for (index = 0; index < TOTAL_RECORDS + TOTAL_RECORDS / 64 + 8; index = index + 1) begin
      while (header_queue.size() > 4) @(negedge clk);
      queue_packet(index % NQ, $urandom_range(1, 256), 0, 0);
    end
    wait_idle();
    settle_all();
    $display("  %0d records and %0d entries left", base.free_records, base.free_entries);
    release_everything();
    alpha_k   = 6;
    cfg_alpha = 6;
    check_tables("phase 5");

    // Phase 6: back-to-back admitted packets at one beat per cycle
    $display("phase 6: admitted packets at line rate");
    for (index = 0; index < NQ; index = index + 1) write_reserved(index, 0);
    alpha_k = 9;
    cfg_alpha = 9;
    release_percent = 100;
    policed_per_mille = 0;
    long_beats = 1;
    hdr_gap_percent = 0;
    ib_gap_percent = 0;
    pk_ready_percent = 100;
    line_rate_start = packets_out + 2;
    line_rate_watch = 1;
    for (index = 0; index < 300; index = index + 1) begin
      while (header_queue.size() > 4) @(negedge clk);
      queue_packet($urandom_range(0, NQ - 1), 16 * $urandom_range(6, 16), 0, 0);
    end
    wait_idle();
    line_rate_watch = 0;
    $display("  %0d idle pk cycles in %0d watched", line_rate_idle, line_rate_cycles);
    if (line_rate_idle != 0 || line_rate_cycles < 1000)
      fail($sformatf("pk_* idled %0d cycles between admitted packets", line_rate_idle));
    release_everything();
    alpha_k = 6;
    cfg_alpha = 6;
    policed_per_mille = 5;
    long_beats = 0;
    hdr_gap_percent = 30;
    ib_gap_percent = 20;
    pk_ready_percent = 80;

    // Phase 7: datapath reset in mid-traffic keeps reservations and caps
    $display("phase 7: dp_rst in mid-traffic");
    for (index = 0; index < NQ; index = index + 1)
    write_reserved(index, (index % 3 == 0) ? TOTAL_BUFFERS / NQ : 0);
    for (index = 0; index < 3; index = index + 1) begin
      release_percent = 10;
      fork
        random_traffic(300, 0);
        begin
          repeat ($urandom_range(300, 1500)) @(negedge clk);
          if ($urandom_range(0, 1) == 0) random_host_write();
          @(negedge clk);
          dp_rst = 1'b1;
          @(negedge clk);
          dp_rst = 1'b0;
          expect_host(`MTM_TBL_ADMIT_QUEUE, `MTM_OP_READ, `MTM_FLD_AQ_USAGE, 0, 0, `MTM_RC_BUSY, 0,
                      0);
        end
      join
      wait_idle();
      release_percent = 0;
      random_traffic(60, NQ / 2);
      wait_idle();
      release_everything();
      check_tables("after dp_rst");
    end

    // Phase 8: full reset in mid-traffic, then an access right after
    $display("phase 8: rst_n in mid-traffic");
    random_host_write();
    fork
      random_traffic(300, 0);
      begin
        repeat (800) @(negedge clk);
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        expect_host(`MTM_TBL_BEAM_CAP, `MTM_OP_READ, `MTM_FLD_BC_CAP, 0, 0, `MTM_RC_BUSY, 0, 0);
      end
    join
    wait_idle();
    release_everything();
    check_tables("after rst_n");
    random_traffic(300, 0);
    wait_idle();
    release_everything();
    check_tables("end");

    // Phase 9: multicast groups, mixed with unicast, with releases per copy
    $display("phase 9: multicast groups");
    write_group(0, (1 << NB) - 1);
    write_group(1, 1);
    write_group(2, (1 << (NB - 1)) | 1);
    write_group(3, 0);
    write_group(4, 32'hFFFF_FFFF);
    write_group(5, 6 & ((1 << NB) - 1));
    mcast_groups = 6;
    mcast_percent = 60;
    write_reserved(2, TOTAL_BUFFERS / 8);
    write_reserved(NQ - 3, TOTAL_BUFFERS / 8);
    release_percent = 12;
    traffic_done = 0;
    fork
      begin
        random_traffic(1500, 0);
        traffic_done = 1;
      end
      begin
        while (!traffic_done) begin
          repeat ($urandom_range(50, 400)) @(negedge clk);
          random_host_write();
        end
      end
    join
    wait_idle();
    release_everything();
    check_tables("phase 9");

    // Phase 10: WRED on three profile sets with two shifts, ECN marking on IPv4 and IPv6
    $display("phase 10: WRED and ECN marking");
    @(negedge clk);
    dp_rst = 1'b1;
    @(negedge clk);
    dp_rst = 1'b0;
    wait_init();
    for (index = 0; index < NQ; index = index + 1) write_reserved(index, 0);
    for (index = 0; index < NB; index = index + 1) write_cap(index, TOTAL_BUFFERS);
    load_seed(16'hACE1);
    write_shift(3, 2);
    write_shift(5, 0);
    write_shift(7, 4);
    write_wred(3, 0, 2, 30, 3000, 1);
    write_wred(3, 1, 1, 16, 9000, 0);
    write_wred(3, 2, 0, 6, 30000, 1);
    write_wred(5, 0, 0, 40000, 65535, 1);
    write_wred(5, 1, 4, 12, 12000, 1);
    write_wred(5, 2, 1, 3, 50000, 0);
    write_wred(7, 0, 6, 60, 2000, 1);
    write_wred(7, 1, 3, 30, 4000, 1);
    write_wred(7, 2, 1, 10, 8000, 0);
    for (index = 0; index < NQ; index = index + 1)
    write_profile_of(index, (index % 3 == 0) ? 3 : (index % 3 == 1) ? 5 : 7);
    ip_mix = 1;
    mcast_percent = 30;
    short_lengths = 1;
    alpha_k = 9;
    cfg_alpha = 9;
    for (index = 0; index < 8; index = index + 1) begin
      release_percent = 0;
      random_traffic(60, (index % 2 == 0) ? NQ : 4);
      wait_idle();
      check_wred_tables($sformatf("phase 10 round %0d", index), 1);
      release_everything();
    end
    check_tables("phase 10");

    // Phase 11: datapath reset in each cycle of the decision frame, with an access in
    // the first cycle after it. Releases now meet decisions, so WRED is left off.
    $display("phase 11: dp_rst in every phase of the frame");
    for (index = 0; index < NQ; index = index + 1) write_profile_of(index, 0);
    mcast_percent = 50;
    for (index = 0; index < 6; index = index + 1) begin
      release_percent = 10;
      fork
        random_traffic(150, 0);
        begin
          repeat ($urandom_range(200, 600)) @(negedge clk);
          while (!u_dut.phase_reg[index]) @(negedge clk);
          dp_rst = 1'b1;
          @(negedge clk);
          dp_rst = 1'b0;
          expect_host(`MTM_TBL_GROUP, `MTM_OP_READ, `MTM_FLD_GR_MASK, 0, 0, `MTM_RC_BUSY, 0, 0);
        end
      join
      wait_idle();
      release_everything();
      check_tables($sformatf("dp_rst in phase %0d", index));
    end
    for (index = 0; index < NQ; index = index + 1) average[index] = 0;
    check_wred_tables("phase 11", 0);
    ip_mix = 0;
    mcast_percent = 0;
    short_lengths = 0;
    alpha_k = 6;
    cfg_alpha = 6;

    // Phase 12: packets to flushed queues. The random phases reach a flushed queue only
    // by chance, so every run ends with these directed drops.
    $display("phase 12: packets to flushed queues");
    wait_init();
    release_percent = 12;
    flushed = outcome_count[`MTM_DROP_FLUSH];
    for (index = 0; index < 4; index = index + 1) begin
      queue_a = (index * 5 + 3) % NQ;
      send_flags(queue_a, 1, 0);
      repeat (APPLY_WINDOW) @(negedge clk);
      queue_packet(queue_a, 64 * (index + 1), 0, 1);
      wait_idle();
      send_flags(queue_a, 0, 0);
      settle_all();
    end
    release_everything();
    check_tables("phase 12");
    if (outcome_count[`MTM_DROP_FLUSH] - flushed != 4)
      fail($sformatf("%0d of 4 packets to flushed queues dropped as flushed",
                     outcome_count[`MTM_DROP_FLUSH] - flushed));

    // Phase 13: copies of one class to every beam released back to back. The last copy
    // of each packet frees the record on the owner word, which the next packet's first
    // copy also changes, and every release must still take one frame.
    $display("phase 13: copy releases at one per frame");
    wait_init();
    write_group(0, (1 << NB) - 1);
    mcast_groups = 1;
    mcast_percent = 100;
    policed_per_mille = 0;
    release_percent = 0;
    for (index = 0; index < 3; index = index + 1) queue_packet(1, 64, 0, 0);
    wait_idle();
    release_watch = 1;
    release_takes = 0;
    release_everything();
    release_watch = 0;
    mcast_percent = 0;
    policed_per_mille = 5;
    check_tables("phase 13");
    $display("  %0d release gaps watched, %0d over one frame", release_gaps, release_slow);
    if (release_gaps < NB) fail("too few copy releases to judge their rate");
    if (release_slow != 0) fail("a copy release missed its frame");

    $display("admit test: %0d copies decided, %0d draws, %0d marks, %0d WRED drops",
             copies_decided, draws_made, marks_made, wred_drops);
    if (draws_made == 0 || marks_made == 0 || wred_drops == 0)
      fail("WRED never drew, marked or dropped");
    $display(
        "admit test: %0d decisions (%0d admitted, %0d threshold, %0d exhausted, %0d flush, %0d error, %0d policed), %0d within reservation",
        decisions, outcome_count[ADMIT], outcome_count[`MTM_DROP_THRESHOLD],
        outcome_count[`MTM_DROP_EXHAUSTED], outcome_count[`MTM_DROP_FLUSH],
        outcome_count[`MTM_DROP_ERROR], outcome_count[`MTM_DROP_POLICED], must_admit_seen);
    $display(
        "admit test: %0d packets out, %0d host accesses (%0d busy), %0d two-queue releases, at most %0d candidate orders",
        packets_out, host_checks, host_busy_seen, pairs_sent, candidates_max);
    if (pairs_sent == 0) fail("no release fell on two queue words");
    if (outcome_count[`MTM_DROP_THRESHOLD] == 0 || outcome_count[`MTM_DROP_EXHAUSTED] == 0 ||
        outcome_count[`MTM_DROP_FLUSH] == 0 || outcome_count[ADMIT] == 0)
      fail("a decision outcome was never reached");
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", errors);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
