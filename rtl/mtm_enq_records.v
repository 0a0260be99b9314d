// Packet record engine

`include "mtm_defs.vh"

module mtm_enq_records #(
    parameter QUEUE_W   = `MTM_QUEUE_W,
    parameter BEAM_W    = `MTM_BEAM_W,
    parameter BUF_W     = `MTM_BUF_W,
    parameter REC_W     = `MTM_REC_W,
    parameter CLASS_W   = QUEUE_W - BEAM_W,
    parameter NUM_BEAMS = 1 << BEAM_W
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [`MTM_TIME_W-1:0] time_now,
    input  wire [`MTM_TIME_W-1:0] cfg_age_limit,
    output wire                   init_done,
    output wire                   fatal,
    output wire                   busy,
    output wire                   enqueue_busy,
    output wire                   release_busy,
    output wire                   record_wait,

    input  wire                        done_valid,
    output wire                        done_ready,
    input  wire                        done_ok,
    input  wire [           BUF_W-1:0] done_head,
    input  wire [           BUF_W-1:0] done_tail,
    input  wire [`MTM_BUF_COUNT_W-1:0] done_count,
    input  wire [      `MTM_LEN_W-1:0] done_length,
    input  wire [   `MTM_REFCNT_W-1:0] done_copies,
    input  wire [       NUM_BEAMS-1:0] done_mask,
    input  wire [         CLASS_W-1:0] done_class,
    input  wire [         QUEUE_W-1:0] done_owner,
    input  wire [    `MTM_COLOR_W-1:0] done_color,
    input  wire                        done_marked,

    input  wire                  eq_room,
    output wire                  eq_valid,
    input  wire                  eq_ready,
    output wire [   QUEUE_W-1:0] eq_queue,
    output wire [     REC_W-1:0] eq_record,
    output wire [`MTM_LEN_W-1:0] eq_length,
    output wire                  eq_marked,

    input  wire                    rr_req_valid,
    output wire                    rr_req_ready,
    input  wire [       REC_W-1:0] rr_req_record,
    output wire                    rr_rsp_valid,
    output wire [       BUF_W-1:0] rr_rsp_head,
    output wire [  `MTM_LEN_W-1:0] rr_rsp_length,
    output wire [ `MTM_TIME_W-1:0] rr_rsp_time,
    output wire                    rr_rsp_aged,
    output wire [`MTM_COLOR_W-1:0] rr_rsp_color,
    output wire                    rr_rsp_error,

    input  wire                   dd_valid,
    output wire                   dd_ready,
    input  wire [      REC_W-1:0] dd_record,
    input  wire [    QUEUE_W-1:0] dd_queue,
    input  wire [ `MTM_LEN_W-1:0] dd_length,
    input  wire [      BUF_W-1:0] dd_tail,
    input  wire                   dd_tail_valid,
    input  wire                   dd_poison,
    input  wire                   qd_valid,
    output wire                   qd_ready,
    input  wire [      REC_W-1:0] qd_record,
    input  wire [    QUEUE_W-1:0] qd_queue,
    input  wire [`MTM_DROP_W-1:0] qd_reason,
    input  wire [ `MTM_LEN_W-1:0] qd_length,

    output wire                        cr_valid,
    input  wire                        cr_ready,
    output wire [           BUF_W-1:0] cr_head,
    output wire [`MTM_BUF_COUNT_W-1:0] cr_count,
    output wire [           BUF_W-1:0] cr_tail,
    output wire                        cr_tail_valid,

    output wire                  rl_valid,
    input  wire                  rl_ready,
    output wire [   QUEUE_W-1:0] rl_queue,
    output wire [`MTM_LEN_W-1:0] rl_length,
    output wire                  rl_copy,
    output wire                  rl_entry,
    output wire                  rl_free,
    output wire [   QUEUE_W-1:0] rl_owner,

    input  wire                   ev_slot_ok,
    output wire                   ev_slot_take,
    output wire                   ev_valid,
    output wire [  `MTM_EV_W-1:0] ev_kind,
    output wire [`MTM_DROP_W-1:0] ev_reason,
    output wire [    QUEUE_W-1:0] ev_queue,
    output wire [            1:0] ev_color,
    output wire [ `MTM_LEN_W-1:0] ev_length,

    input  wire             sc_req_valid,
    output wire             sc_req_ready,
    input  wire [REC_W-1:0] sc_req_index,
    output wire             sc_rsp_valid,
    output wire             sc_rsp_single,
    output wire             sc_rsp_double,

    input  wire inject_arm,
    input  wire inject_double,
    output wire inject_done,

    output wire               dec_error_valid,
    output wire [  REC_W-1:0] dec_error_record,
    output wire [QUEUE_W-1:0] dec_error_queue
);

  localparam LEN_W = `MTM_LEN_W;
  localparam TIME_W = `MTM_TIME_W;
  localparam CNT_W = `MTM_BUF_COUNT_W;
  localparam REFCNT_W = `MTM_REFCNT_W;
  localparam COLOR_W = `MTM_COLOR_W;
  localparam DATA_W = `MTM_REC_DATA_W;
  localparam CHECK_W = $clog2(DATA_W + $clog2(DATA_W + 1) + 1) + 1;
  localparam WORD_W = DATA_W + CHECK_W;
  localparam BEAM_INDEX_W = BEAM_W;

  localparam HEAD_LSB = `MTM_REC_HEAD_LSB;
  localparam LEN_LSB = `MTM_REC_LEN_LSB;
  localparam REFCNT_LSB = `MTM_REC_REFCNT_LSB;
  localparam OWNER_LSB = `MTM_REC_OWNER_LSB;
  localparam TIME_LSB = `MTM_REC_TIME_LSB;
  localparam AGED_BIT = `MTM_REC_AGED;
  localparam POISON_BIT = `MTM_REC_POISON;
  localparam COLOR_LSB = `MTM_REC_COLOR_LSB;
  localparam LINK_LSB = `MTM_REC_LINK_LSB;

  localparam FIFO_DEPTH = 4;
  localparam FIFO_COUNT_W = 3;
  localparam [FIFO_COUNT_W-1:0] SURPLUS_FILL = 2;

  localparam [2:0] READ_NONE = 3'd0;
  localparam [2:0] READ_RECORD = 3'd1;
  localparam [2:0] READ_DECREMENT = 3'd2;
  localparam [2:0] READ_FREE_LIST = 3'd3;
  localparam [2:0] READ_SCRUB = 3'd4;


  localparam RL_W = 2 * QUEUE_W + LEN_W + 3;
  localparam CR_W = 2 * BUF_W + CNT_W + 1;

  // Find the lowest beam of a mask with a tree of pairs, which keeps it in log depth
  function [BEAM_INDEX_W-1:0] lowest_beam(input [NUM_BEAMS-1:0] mask);
    reg [NUM_BEAMS-1:0] found;
    reg [NUM_BEAMS*BEAM_INDEX_W-1:0] index;
    integer level;
    integer node;
    begin
      found = mask;
      index = {(NUM_BEAMS * BEAM_INDEX_W) {1'b0}};
      for (level = 0; level < BEAM_INDEX_W; level = level + 1) begin
        for (node = 0; node < (NUM_BEAMS >> (level + 1)); node = node + 1) begin
          if (found[2*node] || !found[2*node+1]) begin
            index[node*BEAM_INDEX_W+:BEAM_INDEX_W] = index[2*node*BEAM_INDEX_W+:BEAM_INDEX_W];
          end else begin
            index[node*BEAM_INDEX_W+:BEAM_INDEX_W] =
                index[(2*node+1)*BEAM_INDEX_W+:BEAM_INDEX_W] | (1 << level);
          end
          found[node] = found[2*node] || found[2*node+1];
        end
      end
      lowest_beam = index[BEAM_INDEX_W-1:0];
    end
  endfunction

  // Mark one beam
  function [NUM_BEAMS-1:0] beam_bit(input [BEAM_INDEX_W-1:0] beam);
    begin
      beam_bit = {{(NUM_BEAMS - 1) {1'b0}}, 1'b1} << beam;
    end
  endfunction

  // Free list of record indexes
  wire             list_req_valid;
  wire             list_req_ready;
  wire             list_req_write;
  wire [REC_W-1:0] list_req_addr;
  wire [REC_W-1:0] list_req_link;
  wire             list_rsp_valid;
  wire [REC_W-1:0] list_rsp_link;
  wire             list_rsp_error;
  wire             list_out_valid;
  wire             list_out_ready;
  wire [REC_W-1:0] list_out_index;
  wire             list_in_valid;
  wire             list_in_ready;
  wire [REC_W-1:0] list_in_index;
  wire [  REC_W:0] list_free_count;

  mtm_freelist #(
      .IDX_W(REC_W)
  ) u_free_list (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (init_done),
      .fatal        (fatal),
      .free_count   (list_free_count),
      .m_valid      (list_out_valid),
      .m_ready      (list_out_ready),
      .m_index      (list_out_index),
      .s_valid      (list_in_valid),
      .s_ready      (list_in_ready),
      .s_head       (list_in_index),
      .s_tail       (list_in_index),
      .s_count      ({{REC_W{1'b0}}, 1'b1}),
      .mem_req_valid(list_req_valid),
      .mem_req_ready(list_req_ready),
      .mem_req_write(list_req_write),
      .mem_req_addr (list_req_addr),
      .mem_req_link (list_req_link),
      .mem_rsp_valid(list_rsp_valid),
      .mem_rsp_link (list_rsp_link),
      .mem_rsp_error(list_rsp_error)
  );

  // Queue the free list's RAM requests, so that the grant logic never reaches into the list
  localparam LIST_REQ_W = 1 + 2 * REC_W;

  wire list_access_valid;
  wire list_access_write;
  wire [REC_W-1:0] list_access_addr;
  wire [REC_W-1:0] list_access_link;
  wire [1:0] list_access_fill;

  // Abandon and enqueue state
  reg abandoning_reg;
  reg [NUM_BEAMS-1:0] mask_reg;
  reg [BEAM_INDEX_W-1:0] copy_beam_reg;
  reg enqueue_busy_reg;
  reg enqueue_wait_reg;
  reg [NUM_BEAMS-1:0] enqueue_mask_reg;
  reg [BEAM_INDEX_W-1:0] enqueue_beam_reg;
  reg [CLASS_W-1:0] enqueue_class_reg;
  reg [LEN_W-1:0] enqueue_length_reg;
  reg enqueue_marked_reg;
  reg [REC_W-1:0] record_reg;

  // Decrement pipeline: read access, word staged in the RAM, decode, write
  reg dec_read_reg;
  reg dec_ram_reg;
  reg dec_decode_reg;
  reg dec_write_reg;
  reg dec_dropped_reg;
  reg [`MTM_DROP_W-1:0] dec_reason_reg;
  reg [REC_W-1:0] dec_record_reg;
  reg [QUEUE_W-1:0] dec_queue_reg;
  reg [LEN_W-1:0] dec_req_length_reg;
  reg [BUF_W-1:0] dec_tail_reg;
  reg dec_tail_valid_reg;
  reg dec_poison_reg;
  reg [DATA_W-1:0] dec_data_reg;
  reg dec_ok_reg;
  reg dec_free_reg;

  // Access and read pipeline
  reg access_enable_reg;
  reg access_write_reg;
  reg [REC_W-1:0] access_addr_reg;
  reg [WORD_W-1:0] access_word_reg;
  reg [2:0] access_kind_reg;
  reg [2:0] read_kind_reg;
  reg [2:0] word_kind_reg;
  reg [2:0] forward_poison_reg;

  wire [WORD_W-1:0] ram_rdata;
  wire [DATA_W-1:0] word_data;
  wire word_single_error;
  wire word_double_error;

  // Output queues
  wire rl_push;
  wire rl_push_ready;
  wire [RL_W-1:0] rl_push_data;
  wire [FIFO_COUNT_W-1:0] rl_fill;
  wire cr_push;
  wire cr_push_ready;
  wire [CR_W-1:0] cr_push_data;
  wire [FIFO_COUNT_W-1:0] cr_fill;
  wire release_push;
  wire release_push_ready;
  wire [FIFO_COUNT_W-1:0] release_fill;
  wire release_pending;
  wire release_pop;
  wire [REC_W-1:0] release_index;
  wire list_in_take;
  wire write_from_release = release_pending && !list_in_take;
  wire [REC_W-1:0] new_record = write_from_release ? release_index : list_out_index;

  // Grant the record RAM in a fixed order. The write of a decrement owns its slot, and only
  // one decrement is in flight, so nothing else can push a release before its write. Queued
  // free-list requests go before new records, because a pop hands its record out before the
  // link read that the pop queued.
  wire slot_free = !dec_write_reg;
  wire dec_busy = dec_read_reg || dec_ram_reg || dec_decode_reg || dec_write_reg;
  wire room_for_decrement = rl_push_ready && cr_push_ready && release_push_ready;
  wire decrement_open = !dec_busy && !abandoning_reg && room_for_decrement;
  wire decrement_request = (dd_valid || (qd_valid && ev_slot_ok)) && decrement_open;
  wire write_request = done_valid && done_ok && !enqueue_busy_reg &&
      (write_from_release || list_out_valid);

  wire grant_read = init_done && slot_free && rr_req_valid;
  wire grant_dd = init_done && !rr_req_valid && dd_valid && decrement_open;
  wire grant_qd = init_done && !rr_req_valid && !dd_valid && qd_valid && decrement_open &&
      ev_slot_ok;
  wire grant_list = slot_free && !(init_done && (rr_req_valid || decrement_request)) &&
      list_access_valid;
  wire grant_write = init_done && slot_free && !rr_req_valid && !decrement_request &&
      !list_access_valid && write_request;
  wire grant_decrement = grant_dd || grant_qd;

  assign rr_req_ready   = grant_read;
  assign dd_ready       = grant_dd;
  assign qd_ready       = grant_qd;
  assign list_out_ready = grant_write && !write_from_release;

  mtm_fifo #(
      .WIDTH(LIST_REQ_W),
      .DEPTH(2)
  ) u_list_request_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(list_req_valid),
      .s_ready(list_req_ready),
      .s_data ({list_req_write, list_req_addr, list_req_link}),
      .m_valid(list_access_valid),
      .m_ready(grant_list),
      .m_data ({list_access_write, list_access_addr, list_access_link}),
      .count  (list_access_fill)
  );

  // Decode the word of the access granted three cycles ago
  mtm_secded_dec #(
      .DATA_W(DATA_W)
  ) u_decoder (
      .data        (ram_rdata[DATA_W-1:0]),
      .check       (ram_rdata[WORD_W-1:DATA_W]),
      .data_out    (word_data),
      .single_error(word_single_error),
      .double_error(word_double_error)
  );

  wire [BUF_W-1:0] word_head = word_data[HEAD_LSB+:BUF_W];
  wire [LEN_W-1:0] word_length = word_data[LEN_LSB+:LEN_W];
  wire [REFCNT_W-1:0] word_refcnt = word_data[REFCNT_LSB+:REFCNT_W];
  wire [QUEUE_W-1:0] word_owner = word_data[OWNER_LSB+:QUEUE_W];
  wire [TIME_W-1:0] word_time = word_data[TIME_LSB+:TIME_W];
  wire word_aged = word_data[AGED_BIT];
  wire word_poison = word_data[POISON_BIT];
  wire [COLOR_W-1:0] word_color = word_data[COLOR_LSB+:COLOR_W];

  // Modify the record under decrement, and register it for the write
  wire dec_poisoned = word_poison || dec_poison_reg;
  wire dec_last = (word_refcnt == {{(REFCNT_W - 1) {1'b0}}, 1'b1});
  wire [REFCNT_W-1:0] dec_refcnt = (word_refcnt == {REFCNT_W{1'b0}}) ? word_refcnt :
      word_refcnt - 1'b1;

  reg [DATA_W-1:0] dec_data;
  always @(*) begin
    dec_data = word_data;
    dec_data[REFCNT_LSB+:REFCNT_W] = dec_refcnt;
    dec_data[POISON_BIT] = dec_poisoned;
  end

  always @(posedge clk) begin
    if (dec_decode_reg) begin
      dec_data_reg <= dec_data;
      dec_ok_reg   <= !word_double_error;
      dec_free_reg <= !word_double_error && dec_last && !dec_poisoned;
    end
  end

  wire dec_valid_word = dec_write_reg && dec_ok_reg;
  wire dec_free = dec_write_reg && dec_free_reg;
  wire [BUF_W-1:0] dec_head = dec_data_reg[HEAD_LSB+:BUF_W];
  wire [LEN_W-1:0] dec_length = dec_data_reg[LEN_LSB+:LEN_W];
  wire [QUEUE_W-1:0] dec_owner = dec_data_reg[OWNER_LSB+:QUEUE_W];

  // Build a new record
  reg [DATA_W-1:0] new_data;
  always @(*) begin
    new_data = {DATA_W{1'b0}};
    new_data[HEAD_LSB+:BUF_W] = done_head;
    new_data[LEN_LSB+:LEN_W] = done_length;
    new_data[REFCNT_LSB+:REFCNT_W] = done_copies;
    new_data[OWNER_LSB+:QUEUE_W] = done_owner;
    new_data[TIME_LSB+:TIME_W] = time_now;
    new_data[COLOR_LSB+:COLOR_W] = done_color;
  end

  // Build a free-list link word
  reg [DATA_W-1:0] link_data;
  always @(*) begin
    link_data = {DATA_W{1'b0}};
    link_data[LINK_LSB+:REC_W] = list_access_link;
  end

  // Give the scrub the cycles that nothing else wants
  wire scrub_slot = init_done && slot_free && !rr_req_valid && !decrement_request &&
      !list_access_valid && !write_request;
  wire scrub_read;
  wire scrub_write;
  wire [REC_W-1:0] scrub_addr;
  wire [WORD_W-1:0] scrub_word;

  // Mark a record in use aged once it has waited for the age limit
  wire [TIME_W-1:0] word_age = time_now - word_time;
  wire age_due = (cfg_age_limit != {TIME_W{1'b0}}) && (word_age >= cfg_age_limit) &&
      (word_refcnt != {REFCNT_W{1'b0}}) && !word_aged;
  reg [DATA_W-1:0] scrub_data;
  always @(*) begin
    scrub_data = word_data;
    scrub_data[AGED_BIT] = word_aged || age_due;
  end

  // Drive the RAM port
  wire datapath_write = dec_valid_word || grant_write || (grant_list && list_access_write);
  wire ram_write = datapath_write || scrub_write;
  wire ram_enable = dec_valid_word || grant_read || grant_decrement || grant_write || grant_list ||
      scrub_read || scrub_write;
  // Pick write data from registered state only, which keeps the port valids and the decoder
  // out of the encoders. Each source has an encoder of its own, so that the selects only
  // reach the last mux.
  wire write_new = init_done && write_request && !list_access_valid;
  wire [CHECK_W-1:0] new_check;
  wire [CHECK_W-1:0] link_check;
  wire [CHECK_W-1:0] dec_check;
  wire [DATA_W-1:0] ram_data = dec_write_reg ? dec_data_reg : write_new ? new_data : link_data;
  wire [CHECK_W-1:0] ram_check = dec_write_reg ? dec_check : write_new ? new_check : link_check;
  wire [REC_W-1:0] ram_addr = dec_write_reg ? dec_record_reg : grant_read ? rr_req_record :
      grant_dd ? dd_record : grant_qd ? qd_record : grant_write ? new_record :
      grant_list ? list_access_addr : scrub_addr;

  mtm_scrub_port #(
      .ADDR_W (REC_W),
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_scrub (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_valid  (sc_req_valid),
      .req_ready  (sc_req_ready),
      .req_index  (sc_req_index),
      .rsp_valid  (sc_rsp_valid),
      .rsp_single (sc_rsp_single),
      .rsp_double (sc_rsp_double),
      .slot_free  (scrub_slot),
      .grant_read (scrub_read),
      .grant_write(scrub_write),
      .addr       (scrub_addr),
      .wdata      (scrub_word),
      .write_seen (datapath_write),
      .write_addr (ram_addr),
      .read_return(word_kind_reg == READ_SCRUB),
      .read_data  (scrub_data),
      .read_single(word_single_error),
      .read_double(word_double_error),
      .read_modify(age_due && !word_poison)
  );

  // Spoil the next datapath write when the host has armed an injection. The flip sits
  // after the encoders, so the word keeps the check bits of the true data. The arm
  // stays up until the controller sees inject_done, so remember the use.
  reg inject_used_reg;
  reg inject_done_reg;
  wire inject_now = inject_arm && !inject_used_reg && datapath_write;
  wire [DATA_W-1:0] inject_flip = {{(DATA_W - 2) {1'b0}}, inject_double, 1'b1};

  always @(posedge clk) begin
    if (!rst_n) begin
      inject_used_reg <= 1'b0;
      inject_done_reg <= 1'b0;
    end else begin
      inject_used_reg <= inject_arm && (inject_used_reg || inject_now);
      inject_done_reg <= inject_now;
    end
  end

  assign inject_done = inject_done_reg;

  mtm_secded_enc #(
      .DATA_W(DATA_W)
  ) u_new_encoder (
      .data (new_data),
      .check(new_check)
  );

  mtm_secded_enc #(
      .DATA_W(DATA_W)
  ) u_link_encoder (
      .data (link_data),
      .check(link_check)
  );

  mtm_secded_enc #(
      .DATA_W(DATA_W)
  ) u_dec_encoder (
      .data (dec_data_reg),
      .check(dec_check)
  );

  // Register the granted access with its encoded word, so that every macro input comes
  // from a flop
  always @(posedge clk) begin
    if (!rst_n) begin
      access_enable_reg <= 1'b0;
    end else begin
      access_enable_reg <= ram_enable;
    end
  end

  always @(posedge clk) begin
    access_write_reg <= ram_write;
    access_addr_reg <= ram_addr;
    access_word_reg  <= scrub_write ? scrub_word :
        {ram_check, ram_data ^ (inject_now ? inject_flip : {DATA_W{1'b0}})};
  end

  // Write whole words only, which allows the cheaper macros without a bit mask, and stage
  // the read word in the RAM so that each macro output goes straight into a flop
  mtm_ram_sp #(
      .DEPTH         (1 << REC_W),
      .WIDTH         (WORD_W),
      .PARTIAL_WRITES(0),
      .OUT_REG       (1)
  ) u_record_ram (
      .clk  (clk),
      .en   (access_enable_reg),
      .we   (access_write_reg),
      .addr (access_addr_reg),
      .wdata(access_word_reg),
      .wmask({WORD_W{1'b1}}),
      .rdata(ram_rdata)
  );

  // Tag reads through the pipeline
  always @(posedge clk) begin
    if (!rst_n) begin
      access_kind_reg <= READ_NONE;
      read_kind_reg   <= READ_NONE;
      word_kind_reg   <= READ_NONE;
    end else begin
      access_kind_reg <= grant_read ? READ_RECORD : grant_decrement ? READ_DECREMENT :
          (grant_list && !list_access_write) ? READ_FREE_LIST :
          scrub_read ? READ_SCRUB : READ_NONE;
      read_kind_reg <= access_kind_reg;
      word_kind_reg <= read_kind_reg;
    end
  end

  // Step a decrement from its read to its write
  always @(posedge clk) begin
    if (!rst_n) begin
      dec_read_reg   <= 1'b0;
      dec_ram_reg    <= 1'b0;
      dec_decode_reg <= 1'b0;
      dec_write_reg  <= 1'b0;
    end else begin
      dec_read_reg   <= grant_decrement;
      dec_ram_reg    <= dec_read_reg;
      dec_decode_reg <= dec_ram_reg;
      dec_write_reg  <= dec_decode_reg;
    end
  end

  always @(posedge clk) begin
    if (grant_decrement) begin
      dec_record_reg     <= grant_dd ? dd_record : qd_record;
      dec_queue_reg      <= grant_dd ? dd_queue : qd_queue;
      dec_req_length_reg <= grant_dd ? dd_length : qd_length;
      dec_tail_reg       <= dd_tail;
      dec_tail_valid_reg <= grant_dd && dd_tail_valid;
      dec_poison_reg     <= grant_dd && dd_poison;
      dec_dropped_reg    <= grant_qd;
      dec_reason_reg     <= qd_reason;
    end
  end

  // Record reads may pass a decrement between its read and its write. The only field that
  // the decrement changes and a record read returns is the poison bit, so pass it on.
  wire forward_poison = (dec_read_reg || dec_ram_reg || dec_decode_reg) && dec_poison_reg &&
      (rr_req_record == dec_record_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      forward_poison_reg <= 3'b000;
    end else begin
      forward_poison_reg <= {forward_poison_reg[1:0], grant_read && forward_poison};
    end
  end

  // Answer record reads
  reg               rr_valid_reg;
  reg [  BUF_W-1:0] rr_head_reg;
  reg [  LEN_W-1:0] rr_length_reg;
  reg [ TIME_W-1:0] rr_time_reg;
  reg               rr_aged_reg;
  reg [COLOR_W-1:0] rr_color_reg;
  reg               rr_error_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rr_valid_reg <= 1'b0;
    end else begin
      rr_valid_reg <= (word_kind_reg == READ_RECORD);
    end
  end

  always @(posedge clk) begin
    if (word_kind_reg == READ_RECORD) begin
      rr_head_reg   <= word_head;
      rr_length_reg <= word_length;
      rr_time_reg   <= word_time;
      rr_aged_reg   <= word_aged;
      rr_color_reg  <= word_color;
      rr_error_reg  <= word_double_error || word_poison || forward_poison_reg[2];
    end
  end

  assign rr_rsp_valid  = rr_valid_reg;
  assign rr_rsp_head   = rr_head_reg;
  assign rr_rsp_length = rr_length_reg;
  assign rr_rsp_time   = rr_time_reg;
  assign rr_rsp_aged   = rr_aged_reg;
  assign rr_rsp_color  = rr_color_reg;
  assign rr_rsp_error  = rr_error_reg;

  // Answer free-list reads a cycle after the decode, which keeps the decoder off the list state
  reg             list_rsp_valid_reg;
  reg [REC_W-1:0] list_rsp_link_reg;
  reg             list_rsp_error_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      list_rsp_valid_reg <= 1'b0;
    end else begin
      list_rsp_valid_reg <= (word_kind_reg == READ_FREE_LIST);
    end
  end

  always @(posedge clk) begin
    list_rsp_link_reg  <= word_data[LINK_LSB+:REC_W];
    list_rsp_error_reg <= word_double_error;
  end

  assign list_rsp_valid = list_rsp_valid_reg;
  assign list_rsp_link  = list_rsp_link_reg;
  assign list_rsp_error = list_rsp_error_reg;

  // Abandon failed packets one copy at a time. The beam of the next copy is found a cycle
  // ahead, like that of the next enqueue command.
  wire [BEAM_INDEX_W-1:0] done_beam = lowest_beam(done_mask);
  wire [BEAM_INDEX_W-1:0] mask_beam = lowest_beam(mask_reg);
  wire last_copy = (mask_reg == {NUM_BEAMS{1'b0}});
  wire [QUEUE_W-1:0] copy_queue = {copy_beam_reg[BEAM_W-1:0], done_class};
  wire abandon_push = abandoning_reg && rl_push_ready && cr_push_ready && !dec_busy && ev_slot_ok;

  always @(posedge clk) begin
    if (!rst_n) begin
      abandoning_reg <= 1'b0;
      mask_reg       <= {NUM_BEAMS{1'b0}};
      copy_beam_reg  <= {BEAM_INDEX_W{1'b0}};
    end else if (!abandoning_reg) begin
      if (done_valid && !done_ok) begin
        abandoning_reg <= 1'b1;
        mask_reg       <= done_mask & ~beam_bit(done_beam);
        copy_beam_reg  <= done_beam;
      end
    end else if (abandon_push) begin
      mask_reg      <= mask_reg & ~beam_bit(mask_beam);
      copy_beam_reg <= mask_beam;
      if (last_copy) begin
        abandoning_reg <= 1'b0;
      end
    end
  end

  assign done_ready = grant_write || (abandon_push && last_copy);

  // Send one enqueue command per copy once the record is in the RAM, which is a cycle after
  // its grant. The beam of the next command is found a cycle ahead, which keeps the priority
  // encoder off the eq_* outputs.
  wire [BEAM_INDEX_W-1:0] enqueue_next = lowest_beam(enqueue_mask_reg);
  reg enqueue_hold_reg;
  wire enqueue_show = enqueue_busy_reg && !enqueue_wait_reg && (eq_room || enqueue_hold_reg);
  wire enqueue_take = enqueue_show && eq_ready;

  // Present a new command only while the statistics unit has room for its event, and keep
  // a presented command up until qman takes it
  always @(posedge clk) begin
    if (!rst_n) begin
      enqueue_hold_reg <= 1'b0;
    end else begin
      enqueue_hold_reg <= enqueue_show && !eq_ready;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      enqueue_wait_reg <= 1'b0;
    end else begin
      enqueue_wait_reg <= grant_write;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      enqueue_busy_reg   <= 1'b0;
      enqueue_mask_reg   <= {NUM_BEAMS{1'b0}};
      enqueue_beam_reg   <= {BEAM_INDEX_W{1'b0}};
      enqueue_class_reg  <= {CLASS_W{1'b0}};
      enqueue_length_reg <= {LEN_W{1'b0}};
      enqueue_marked_reg <= 1'b0;
      record_reg         <= {REC_W{1'b0}};
    end else if (grant_write) begin
      enqueue_busy_reg   <= 1'b1;
      enqueue_mask_reg   <= done_mask & ~beam_bit(done_beam);
      enqueue_beam_reg   <= done_beam;
      enqueue_class_reg  <= done_class;
      enqueue_length_reg <= done_length;
      enqueue_marked_reg <= done_marked;
      record_reg         <= new_record;
    end else if (enqueue_take) begin
      enqueue_mask_reg <= enqueue_mask_reg & ~beam_bit(enqueue_next);
      enqueue_beam_reg <= enqueue_next;
      if (enqueue_mask_reg == {NUM_BEAMS{1'b0}}) begin
        enqueue_busy_reg <= 1'b0;
      end
    end
  end

  assign eq_valid = enqueue_show;
  assign eq_queue = {enqueue_beam_reg[BEAM_W-1:0], enqueue_class_reg};
  assign eq_record = record_reg;
  assign eq_length = enqueue_length_reg;
  assign eq_marked = enqueue_marked_reg;

  // Count each copy that qman dropped when its decrement writes the record, whose color
  // it now has, and each copy of an abandoned packet. Abandons wait for an idle decrement,
  // and both take their event slot when they start.
  assign ev_slot_take = grant_qd || abandon_push;
  reg ev_valid_reg;
  reg [`MTM_DROP_W-1:0] ev_reason_reg;
  reg [QUEUE_W-1:0] ev_queue_reg;
  reg [COLOR_W-1:0] ev_color_reg;
  reg [LEN_W-1:0] ev_length_reg;
  wire dec_drop_event = dec_write_reg && dec_dropped_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ev_valid_reg <= 1'b0;
    end else begin
      ev_valid_reg <= dec_drop_event || abandon_push;
    end
  end

  always @(posedge clk) begin
    if (dec_drop_event) begin
      ev_reason_reg <= dec_reason_reg;
      ev_queue_reg  <= dec_queue_reg;
      ev_color_reg  <= dec_ok_reg ? dec_data_reg[COLOR_LSB+:COLOR_W] : `MTM_COLOR_RED;
      ev_length_reg <= dec_req_length_reg;
    end else begin
      ev_reason_reg <= `MTM_DROP_ERROR;
      ev_queue_reg  <= copy_queue;
      ev_color_reg  <= done_color;
      ev_length_reg <= done_length;
    end
  end

  assign ev_valid  = ev_valid_reg;
  assign ev_kind   = `MTM_EV_DROP;
  assign ev_reason = ev_reason_reg;
  assign ev_queue  = ev_queue_reg;
  assign ev_color  = ev_color_reg;
  assign ev_length = ev_length_reg;

  // Releases from decrements and abandoned packets
  wire [CNT_W-1:0] dec_buffers;
  wire [  LEN_W:0] dec_length_plus = {1'b0, dec_length} + {{(LEN_W - 7) {1'b0}}, 8'd255};
  assign dec_buffers = dec_length_plus[8+:CNT_W];

  // Release every decrement's copy with the length that came with the request, so that
  // an unreadable record still gives its usage back
  assign rl_push = dec_write_reg || abandon_push;
  assign rl_push_data = dec_write_reg ?
      {dec_queue_reg, dec_req_length_reg, 1'b1, 1'b0, dec_free_reg,
       dec_ok_reg ? dec_owner : dec_queue_reg} :
      {copy_queue, done_length, 1'b1, 1'b1, last_copy, done_owner};

  mtm_fifo #(
      .WIDTH(RL_W),
      .DEPTH(FIFO_DEPTH)
  ) u_release_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(rl_push),
      .s_ready(rl_push_ready),
      .s_data (rl_push_data),
      .m_valid(rl_valid),
      .m_ready(rl_ready),
      .m_data ({rl_queue, rl_length, rl_copy, rl_entry, rl_free, rl_owner}),
      .count  (rl_fill)
  );

  assign cr_push = dec_free || (abandon_push && last_copy);
  assign cr_push_data = dec_write_reg ?
      {dec_head, dec_buffers, dec_tail_reg, dec_tail_valid_reg} :
      {done_head, done_count, done_tail, 1'b1};

  mtm_fifo #(
      .WIDTH(CR_W),
      .DEPTH(FIFO_DEPTH)
  ) u_chain_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(cr_push),
      .s_ready(cr_push_ready),
      .s_data (cr_push_data),
      .m_valid(cr_valid),
      .m_ready(cr_ready),
      .m_data ({cr_head, cr_count, cr_tail, cr_tail_valid}),
      .count  (cr_fill)
  );

  // Keep freed records for the next packet, so that the free list needs no access in steady state
  assign release_push = dec_free;

  mtm_fifo #(
      .WIDTH(REC_W),
      .DEPTH(FIFO_DEPTH)
  ) u_record_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(release_push),
      .s_ready(release_push_ready),
      .s_data (dec_record_reg),
      .m_valid(release_pending),
      .m_ready(release_pop),
      .m_data (release_index),
      .count  (release_fill)
  );

  // Hand surplus records back to the free list
  assign list_in_valid = (release_fill >= SURPLUS_FILL);
  assign list_in_index = release_index;
  assign list_in_take  = list_in_valid && list_in_ready;
  assign release_pop   = (grant_write && write_from_release) || list_in_take;

  // Report a decrement that found its record unreadable
  reg dec_error_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      dec_error_reg <= 1'b0;
    end else begin
      dec_error_reg <= dec_write_reg && !dec_ok_reg;
    end
  end

  assign dec_error_valid = dec_error_reg;
  assign dec_error_record = dec_record_reg;
  assign dec_error_queue = dec_queue_reg;

  assign record_wait = done_valid && done_ok && !enqueue_busy_reg && !write_from_release &&
      !list_out_valid;

  assign enqueue_busy = enqueue_busy_reg;
  assign release_busy = abandoning_reg || dec_busy || rl_valid || cr_valid;
  assign busy = enqueue_busy_reg || release_busy;

  wire unused_ok = &{
    1'b0,
    word_owner,
    rl_fill,
    cr_fill,
    list_access_fill,
    dec_length_plus[LEN_W],
    dec_length_plus[7:0],
    list_free_count
  };

endmodule
