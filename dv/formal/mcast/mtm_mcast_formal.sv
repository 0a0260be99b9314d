// Multicast buffer release proof harness

`include "mtm_defs.vh"

module mtm_mcast_formal #(
    parameter QUEUE_W = 2,
    parameter BEAM_W  = 1,
    parameter BUF_W   = 4,
    parameter REC_W   = 3
) (
    input wire clk,

    input wire                   take,
    input wire                   offer,
    input wire                   offer_ok,
    input wire [(1<<BEAM_W)-1:0] offer_mask,
    input wire                   eq_ready,
    input wire                   read_start,
    input wire [      BUF_W-1:0] read_head,
    input wire                   flush_start,
    input wire [      BUF_W-1:0] flush_head,
    input wire                   rl_ready
);

  localparam CLASS_W = QUEUE_W - BEAM_W;
  localparam NUM_BEAMS = 1 << BEAM_W;
  localparam COUNT = 1 << BUF_W;
  localparam CNT_W = `MTM_BUF_COUNT_W;

  // Hold reset in the first cycle
  reg rst_n = 1'b0;
  always @(posedge clk) begin
    rst_n <= 1'b1;
  end

  wire             alloc_init_done;
  wire             alloc_fatal;
  wire [  BUF_W:0] free_count;
  wire             ab_valid;
  wire [BUF_W-1:0] ab_buffer;
  wire             lw_ready;
  wire             cr_valid;
  wire             cr_ready;
  wire [BUF_W-1:0] cr_head;
  wire [CNT_W-1:0] cr_count;
  wire [BUF_W-1:0] cr_tail;
  wire             cr_tail_valid;
  wire             records_init_done;
  wire             records_fatal;
  wire             done_ready;
  wire             eq_valid;
  wire [REC_W-1:0] eq_record;
  wire             dd_ready;
  wire             qd_ready;

  // Packets under construction: up to two buffers, linked once the second is taken
  reg              building_reg;
  reg  [BUF_W-1:0] build_head_reg;
  reg  [BUF_W-1:0] build_tail_reg;
  reg  [CNT_W-1:0] build_count_reg;
  reg              linking_reg;
  reg              done_valid_reg;
  reg              done_ok_reg;
  reg  [BUF_W-1:0] done_head_reg;
  reg  [BUF_W-1:0] done_tail_reg;
  reg  [CNT_W-1:0] done_count_reg;
  reg  [NUM_BEAMS-1:0] done_mask_reg;

  wire take_ready = take && (!building_reg || (build_count_reg == 1 && !linking_reg));

  // Decrements from the reader and from a flush, each held until taken
  reg              dd_valid_reg;
  reg  [BUF_W-1:0] dd_head_reg;
  reg              qd_valid_reg;
  reg  [BUF_W-1:0] qd_head_reg;

  // Packet state, kept per head buffer, which is unique to each packet in flight
  reg  [COUNT-1:0] held_reg;
  reg  [BUF_W-1:0] owner[0:COUNT-1];
  reg  [BUF_W-1:0] second[0:COUNT-1];
  reg  [CNT_W-1:0] size[0:COUNT-1];
  reg  [COUNT-1:0] live_reg;
  reg  [COUNT-1:0] abandoned_reg;
  reg  [COUNT-1:0] named_reg;
  reg  [      1:0] queued[0:COUNT-1];
  reg  [      1:0] left[0:COUNT-1];
  reg  [REC_W-1:0] record_of[0:COUNT-1];
  reg  [BUF_W-1:0] enqueue_head_reg;

  mtm_alloc #(
      .BUF_W(BUF_W)
  ) u_alloc (
      .clk          (clk),
      .rst_n        (rst_n),
      .dp_rst       (1'b0),
      .init_done    (alloc_init_done),
      .fatal        (alloc_fatal),
      .free_count   (free_count),
      .ab_valid     (ab_valid),
      .ab_ready     (take_ready),
      .ab_buffer    (ab_buffer),
      .lw_valid     (linking_reg),
      .lw_ready     (lw_ready),
      .lw_buffer    (build_head_reg),
      .lw_next      (build_tail_reg),
      .cr_valid     (cr_valid),
      .cr_ready     (cr_ready),
      .cr_head      (cr_head),
      .cr_count     (cr_count),
      .cr_tail      (cr_tail),
      .cr_tail_valid(cr_tail_valid),
      .nb_req_valid (1'b0),
      .nb_req_ready (),
      .nb_req_buffer({BUF_W{1'b0}}),
      .nb_rsp_valid (),
      .nb_rsp_next  (),
      .nb_rsp_error (),
      .sc_req_valid (1'b0),
      .sc_req_ready (),
      .sc_req_index ({BUF_W{1'b0}}),
      .sc_rsp_valid (),
      .sc_rsp_single(),
      .sc_rsp_double(),
      .inject_arm   (1'b0),
      .inject_double(1'b0),
      .inject_done  (),
      .walk_error_valid (),
      .walk_error_buffer()
  );

  mtm_enq_records #(
      .QUEUE_W(QUEUE_W),
      .BEAM_W (BEAM_W),
      .BUF_W  (BUF_W),
      .REC_W  (REC_W)
  ) u_records (
      .clk          (clk),
      .rst_n        (rst_n),
      .time_now     ({`MTM_TIME_W{1'b0}}),
      .cfg_age_limit({`MTM_TIME_W{1'b0}}),
      .init_done    (records_init_done),
      .fatal        (records_fatal),
      .busy         (),
      .done_valid   (done_valid_reg),
      .done_ready   (done_ready),
      .done_ok      (done_ok_reg),
      .done_head    (done_head_reg),
      .done_tail    (done_tail_reg),
      .done_count   (done_count_reg),
      .done_length  ({done_count_reg[`MTM_LEN_W-9:0], 8'd0}),
      .done_copies  ({{(`MTM_REFCNT_W - 2) {1'b0}}, &done_mask_reg, ^done_mask_reg}),
      .done_mask    (done_mask_reg),
      .done_class   ({CLASS_W{1'b0}}),
      .done_owner   ({QUEUE_W{1'b0}}),
      .done_color   (`MTM_COLOR_GREEN),
      .done_marked  (1'b0),
      .eq_room      (1'b1),
      .eq_valid     (eq_valid),
      .eq_ready     (eq_ready),
      .eq_queue     (),
      .eq_record    (eq_record),
      .eq_length    (),
      .rr_req_valid (1'b0),
      .rr_req_ready (),
      .rr_req_record({REC_W{1'b0}}),
      .rr_rsp_valid (),
      .rr_rsp_head  (),
      .rr_rsp_length(),
      .rr_rsp_time  (),
      .rr_rsp_aged  (),
      .rr_rsp_color (),
      .rr_rsp_error (),
      .dd_valid     (dd_valid_reg),
      .dd_ready     (dd_ready),
      .dd_record    (record_of[dd_head_reg]),
      .dd_queue     ({QUEUE_W{1'b0}}),
      .dd_tail      (second[dd_head_reg]),
      .dd_tail_valid(1'b1),
      .dd_length    ({`MTM_LEN_W{1'b0}}),
      .dd_poison    (1'b0),
      .qd_valid     (qd_valid_reg),
      .qd_ready     (qd_ready),
      .qd_record    (record_of[qd_head_reg]),
      .qd_queue     ({QUEUE_W{1'b0}}),
      .qd_reason    (`MTM_DROP_FLUSH),
      .qd_length    ({`MTM_LEN_W{1'b0}}),
      .cr_valid     (cr_valid),
      .cr_ready     (cr_ready),
      .cr_head      (cr_head),
      .cr_count     (cr_count),
      .cr_tail      (cr_tail),
      .cr_tail_valid(cr_tail_valid),
      .rl_valid     (),
      .rl_ready     (rl_ready),
      .rl_queue     (),
      .rl_length    (),
      .rl_copy      (),
      .rl_entry     (),
      .rl_free      (),
      .rl_owner     (),
      .ev_slot_ok   (1'b1),
      .ev_slot_take (),
      .ev_valid     (),
      .ev_kind      (),
      .ev_reason    (),
      .ev_queue     (),
      .ev_color     (),
      .ev_length    (),
      .sc_req_valid (1'b0),
      .sc_req_ready (),
      .sc_req_index ({REC_W{1'b0}}),
      .sc_rsp_valid (),
      .sc_rsp_single(),
      .sc_rsp_double(),
      .inject_arm   (1'b0),
      .inject_double(1'b0),
      .inject_done  (),
      .dec_error_valid (),
      .dec_error_record(),
      .dec_error_queue ()
  );

  wire ab_fire = ab_valid && take && !building_reg;
  wire lw_fire = linking_reg && lw_ready;
  wire done_fire = done_valid_reg && done_ready;
  wire eq_fire = eq_valid && eq_ready;
  wire dd_fire = dd_valid_reg && dd_ready;
  wire qd_fire = qd_valid_reg && qd_ready;
  wire cr_fire = cr_valid && cr_ready;
  wire second_take = ab_valid && take_ready && building_reg;

  // Start a packet with one buffer, add a second and link it, then hand it over
  always @(posedge clk) begin
    if (!rst_n) begin
      building_reg   <= 1'b0;
      linking_reg    <= 1'b0;
      done_valid_reg <= 1'b0;
    end else begin
      if (ab_fire) begin
        building_reg    <= 1'b1;
        build_head_reg  <= ab_buffer;
        build_tail_reg  <= ab_buffer;
        build_count_reg <= 1;
      end
      if (second_take) begin
        build_tail_reg  <= ab_buffer;
        build_count_reg <= 2;
        linking_reg     <= 1'b1;
      end
      if (lw_fire) begin
        linking_reg <= 1'b0;
      end
      if (building_reg && !linking_reg && !second_take && offer && !done_valid_reg) begin
        building_reg   <= 1'b0;
        done_valid_reg <= 1'b1;
        done_ok_reg    <= offer_ok;
        done_head_reg  <= build_head_reg;
        done_tail_reg  <= build_tail_reg;
        done_count_reg <= build_count_reg;
        done_mask_reg  <= offer_mask;
      end
      if (done_fire) begin
        done_valid_reg <= 1'b0;
      end
    end
  end

  // The second buffer of a packet in construction is taken through the same handshake
  wire take_second = second_take;

  // Follow every buffer and packet
  integer index;
  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg      <= {COUNT{1'b0}};
      live_reg      <= {COUNT{1'b0}};
      abandoned_reg <= {COUNT{1'b0}};
      named_reg     <= {COUNT{1'b0}};
      for (index = 0; index < COUNT; index = index + 1) begin
        queued[index] <= 2'd0;
        left[index]   <= 2'd0;
      end
    end else begin
      if (ab_fire) begin
        held_reg[ab_buffer] <= 1'b1;
        owner[ab_buffer]    <= ab_buffer;
        second[ab_buffer]   <= ab_buffer;
        size[ab_buffer]     <= 1;
      end
      if (take_second) begin
        held_reg[ab_buffer]     <= 1'b1;
        owner[ab_buffer]        <= build_head_reg;
        second[build_head_reg]  <= ab_buffer;
        size[build_head_reg]    <= 2;
      end
      if (done_fire) begin
        live_reg[done_head_reg]  <= 1'b1;
        named_reg[done_head_reg] <= 1'b0;
        if (done_ok_reg) begin
          left[done_head_reg] <= {1'b0, done_mask_reg[0]} + {1'b0, done_mask_reg[NUM_BEAMS-1]};
          enqueue_head_reg    <= done_head_reg;
        end else begin
          abandoned_reg[done_head_reg] <= 1'b1;
          left[done_head_reg]          <= 2'd0;
        end
      end
      if (eq_fire) begin
        named_reg[enqueue_head_reg] <= 1'b1;
        record_of[enqueue_head_reg] <= eq_record;
        queued[enqueue_head_reg]    <= queued[enqueue_head_reg] + 2'd1;
      end
      if (dd_fire) begin
        queued[dd_head_reg] <= queued[dd_head_reg] - 2'd1 - (qd_fire && qd_head_reg == dd_head_reg);
        left[dd_head_reg]   <= left[dd_head_reg] - 2'd1 - (qd_fire && qd_head_reg == dd_head_reg);
      end
      if (qd_fire && !(dd_fire && qd_head_reg == dd_head_reg)) begin
        queued[qd_head_reg] <= queued[qd_head_reg] - 2'd1;
        left[qd_head_reg]   <= left[qd_head_reg] - 2'd1;
      end
      if (cr_fire) begin
        live_reg[cr_head]      <= 1'b0;
        abandoned_reg[cr_head] <= 1'b0;
        held_reg[cr_head]      <= 1'b0;
        if (cr_count == 2) begin
          held_reg[second[cr_head]] <= 1'b0;
        end
      end
    end
  end

  // Start decrements only for copies that are queued and not already being decremented
  wire [1:0] read_pending = (dd_valid_reg && dd_head_reg == read_head) ? 2'd1 : 2'd0;
  wire [1:0] flush_pending = (qd_valid_reg && qd_head_reg == flush_head) ? 2'd1 : 2'd0;

  always @(posedge clk) begin
    if (!rst_n) begin
      dd_valid_reg <= 1'b0;
      qd_valid_reg <= 1'b0;
    end else begin
      if (dd_fire) begin
        dd_valid_reg <= 1'b0;
      end
      if (qd_fire) begin
        qd_valid_reg <= 1'b0;
      end
      if (read_start && (!dd_valid_reg || dd_fire)) begin
        dd_valid_reg <= 1'b1;
        dd_head_reg  <= read_head;
      end
      if (flush_start && (!qd_valid_reg || qd_fire)) begin
        qd_valid_reg <= 1'b1;
        qd_head_reg  <= flush_head;
      end
    end
  end

  wire [2:0] in_flight_read = {2'b00, dd_valid_reg && !dd_fire && dd_head_reg == read_head} +
      {2'b00, qd_valid_reg && !qd_fire && qd_head_reg == read_head};
  wire [2:0] in_flight_flush = {2'b00, dd_valid_reg && !dd_fire && dd_head_reg == flush_head} +
      {2'b00, qd_valid_reg && !qd_fire && qd_head_reg == flush_head};

  always @(*) begin
    assume (offer_mask != {NUM_BEAMS{1'b0}});
    if (read_start && (!dd_valid_reg || dd_fire)) begin
      assume (named_reg[read_head] && live_reg[read_head] &&
              {1'b0, queued[read_head]} > in_flight_read);
    end
    if (flush_start && (!qd_valid_reg || qd_fire)) begin
      assume (named_reg[flush_head] && live_reg[flush_head] &&
              {1'b0, queued[flush_head]} > in_flight_flush +
              ((read_start && (!dd_valid_reg || dd_fire) && read_head == flush_head) ? 3'd1 : 3'd0));
    end
  end

  // Count the held buffers
  reg [BUF_W:0] held_count;
  always @(*) begin
    held_count = {(BUF_W + 1) {1'b0}};
    for (index = 0; index < COUNT; index = index + 1) begin
      held_count = held_count + held_reg[index];
    end
  end

  // Show that the depth reaches a state with every buffer held
  always @(posedge clk) begin
    if (rst_n) begin
      cover (held_count == COUNT);
    end
  end

  reg [BUF_W:0] held_before_reg;
  reg           counting_reg;
  always @(posedge clk) begin
    held_before_reg <= held_count;
    counting_reg    <= rst_n && alloc_init_done;
  end

  // Show how far the depth reaches: a two-copy packet freed after a flush and a read
  reg [COUNT-1:0] flushed_reg;
  reg [COUNT-1:0] read_reg;
  reg [COUNT-1:0] pair_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      flushed_reg <= {COUNT{1'b0}};
      read_reg    <= {COUNT{1'b0}};
      pair_reg    <= {COUNT{1'b0}};
    end else begin
      if (qd_fire) flushed_reg[qd_head_reg] <= 1'b1;
      if (dd_fire) read_reg[dd_head_reg] <= 1'b1;
      if (done_fire) begin
        flushed_reg[done_head_reg] <= 1'b0;
        read_reg[done_head_reg]    <= 1'b0;
        pair_reg[done_head_reg]    <= done_ok_reg && (&done_mask_reg);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cover (cr_fire && pair_reg[cr_head] && flushed_reg[cr_head] && read_reg[cr_head]);
    end
  end

  // Check that a chain goes back once, after its last copy, with exactly its own buffers,
  // and that every buffer is free or held
  always @(posedge clk) begin
    if (rst_n) begin
      if (counting_reg) begin
        assert (free_count + held_before_reg == COUNT);
      end
      if (ab_fire || take_second) begin
        assert (!held_reg[ab_buffer]);
      end
      if (cr_fire) begin
        assert (live_reg[cr_head]);
        assert (abandoned_reg[cr_head] || (named_reg[cr_head] && left[cr_head] == 2'd0));
        assert (held_reg[cr_head] && owner[cr_head] == cr_head);
        assert (cr_count == size[cr_head]);
        if (cr_count == 2) begin
          assert (held_reg[second[cr_head]] && owner[second[cr_head]] == cr_head);
        end
      end
      assert (!alloc_fatal && !records_fatal);
    end
  end

endmodule
