// Buffer allocator

`include "mtm_defs.vh"

module mtm_alloc #(
    parameter BUF_W = `MTM_BUF_W
) (
    input  wire           clk,
    input  wire           rst_n,
    input  wire           dp_rst,
    output wire           init_done,
    output wire           fatal,
    output wire [BUF_W:0] free_count,

    output wire             ab_valid,
    input  wire             ab_ready,
    output wire [BUF_W-1:0] ab_buffer,

    input  wire             lw_valid,
    output wire             lw_ready,
    input  wire [BUF_W-1:0] lw_buffer,
    input  wire [BUF_W-1:0] lw_next,

    input  wire                        cr_valid,
    output wire                        cr_ready,
    input  wire [           BUF_W-1:0] cr_head,
    input  wire [`MTM_BUF_COUNT_W-1:0] cr_count,
    input  wire [           BUF_W-1:0] cr_tail,
    input  wire                        cr_tail_valid,

    input  wire             nb_req_valid,
    output wire             nb_req_ready,
    input  wire [BUF_W-1:0] nb_req_buffer,
    output wire             nb_rsp_valid,
    output wire [BUF_W-1:0] nb_rsp_next,
    output wire             nb_rsp_error,

    input  wire             sc_req_valid,
    output wire             sc_req_ready,
    input  wire [BUF_W-1:0] sc_req_index,
    output wire             sc_rsp_valid,
    output wire             sc_rsp_single,
    output wire             sc_rsp_double,

    input  wire inject_arm,
    input  wire inject_double,
    output wire inject_done,

    output wire             walk_error_valid,
    output wire [BUF_W-1:0] walk_error_buffer
);

  localparam CNT_W = `MTM_BUF_COUNT_W;
  localparam CHECK_W = $clog2(BUF_W + $clog2(BUF_W + 1) + 1) + 1;
  localparam WORD_W = BUF_W + CHECK_W;
  localparam LIST_COUNT_W = BUF_W + 1;

  localparam [2:0] READ_NONE = 3'd0;
  localparam [2:0] READ_NEXT = 3'd1;
  localparam [2:0] READ_LIST = 3'd2;
  localparam [2:0] READ_WALK = 3'd3;
  localparam [2:0] READ_SCRUB = 3'd4;

  // Every piece of buffer state restarts on a datapath reset
  wire                    engine_rst_n = rst_n && !dp_rst;

  // Free list threaded through the link RAM
  wire                    list_req_valid;
  wire                    list_req_ready;
  wire                    list_req_write;
  wire [       BUF_W-1:0] list_req_addr;
  wire [       BUF_W-1:0] list_req_link;
  wire                    list_rsp_valid;
  wire [       BUF_W-1:0] list_rsp_link;
  wire                    list_rsp_error;
  wire                    list_in_valid;
  wire                    list_in_ready;
  wire [       BUF_W-1:0] list_in_head;
  wire [       BUF_W-1:0] list_in_tail;
  wire [LIST_COUNT_W-1:0] list_in_count;
  wire [LIST_COUNT_W-1:0] list_free_count;
  wire                    list_out_valid;
  wire                    list_out_ready;
  wire [       BUF_W-1:0] list_out_index;

  mtm_freelist #(
      .IDX_W(BUF_W)
  ) u_free_list (
      .clk          (clk),
      .rst_n        (engine_rst_n),
      .init_done    (init_done),
      .fatal        (fatal),
      .free_count   (list_free_count),
      .m_valid      (list_out_valid),
      .m_ready      (list_out_ready),
      .m_index      (list_out_index),
      .s_valid      (list_in_valid),
      .s_ready      (list_in_ready),
      .s_head       (list_in_head),
      .s_tail       (list_in_tail),
      .s_count      (list_in_count),
      .mem_req_valid(list_req_valid),
      .mem_req_ready(list_req_ready),
      .mem_req_write(list_req_write),
      .mem_req_addr (list_req_addr),
      .mem_req_link (list_req_link),
      .mem_rsp_valid(list_rsp_valid),
      .mem_rsp_link (list_rsp_link),
      .mem_rsp_error(list_rsp_error)
  );

  // Hand out buffers from a two-entry queue, so that ab_ready only reaches the queue
  wire [1:0] handout_fill;

  mtm_fifo #(
      .WIDTH(BUF_W),
      .DEPTH(2)
  ) u_handout_fifo (
      .clk    (clk),
      .rst_n  (engine_rst_n),
      .s_valid(list_out_valid),
      .s_ready(list_out_ready),
      .s_data (list_out_index),
      .m_valid(ab_valid),
      .m_ready(ab_ready),
      .m_data (ab_buffer),
      .count  (handout_fill)
  );

  // Tail walk state
  reg walk_busy_reg;
  reg walk_reading_reg;
  reg [BUF_W-1:0] walk_head_reg;
  reg [BUF_W-1:0] walk_at_reg;
  reg [CNT_W-1:0] walk_left_reg;
  reg [CNT_W-1:0] walk_count_reg;

  wire walk_request = walk_busy_reg && !walk_reading_reg && (walk_left_reg != 0);
  reg walk_done_reg;
  wire walk_done = walk_done_reg;
  wire last_link = (walk_left_reg == {{(CNT_W - 1) {1'b0}}, 1'b1});

  // Queue the free list's requests, so that the grant logic never reaches into the list
  wire list_access_valid;
  wire list_access_write;
  wire [BUF_W-1:0] list_access_addr;
  wire [BUF_W-1:0] list_access_link;
  wire [1:0] list_access_fill;

  // Grant the link RAM: next-buffer reads, free list, link writes, walk. Queued free-list
  // requests go before link writes, because a pop hands its buffer out before the link
  // read that the pop queued.
  wire grant_next = init_done && nb_req_valid;
  wire grant_list = !(init_done && nb_req_valid) && list_access_valid;
  wire grant_link = init_done && !nb_req_valid && !list_access_valid && lw_valid;
  wire grant_walk = init_done && !nb_req_valid && !list_access_valid && !lw_valid && walk_request;

  mtm_fifo #(
      .WIDTH(1 + 2 * BUF_W),
      .DEPTH(2)
  ) u_list_request_fifo (
      .clk    (clk),
      .rst_n  (engine_rst_n),
      .s_valid(list_req_valid),
      .s_ready(list_req_ready),
      .s_data ({list_req_write, list_req_addr, list_req_link}),
      .m_valid(list_access_valid),
      .m_ready(grant_list),
      .m_data ({list_access_write, list_access_addr, list_access_link}),
      .count  (list_access_fill)
  );

  assign nb_req_ready = grant_next;
  assign lw_ready     = grant_link;

  // Give the scrub the cycles that nothing else wants
  wire scrub_slot = init_done && !nb_req_valid && !list_access_valid && !lw_valid &&
      !walk_request;
  wire scrub_read;
  wire scrub_write;
  wire [BUF_W-1:0] scrub_addr;
  wire [WORD_W-1:0] scrub_word;
  wire scrub_return;
  wire [BUF_W-1:0] word_link;
  wire word_single_error;
  wire word_double_error;

  wire datapath_write = grant_link || (grant_list && list_access_write);
  wire ram_enable = grant_next || grant_link || grant_list || grant_walk || scrub_read ||
      scrub_write;
  wire ram_write = datapath_write || scrub_write;
  wire [BUF_W-1:0] ram_addr = grant_next ? nb_req_buffer : grant_list ? list_access_addr :
      grant_link ? lw_buffer : grant_walk ? walk_at_reg : scrub_addr;
  wire [BUF_W-1:0] ram_data = grant_link ? lw_next : list_access_link;

  mtm_scrub_port #(
      .ADDR_W (BUF_W),
      .DATA_W (BUF_W),
      .CHECK_W(CHECK_W)
  ) u_scrub (
      .clk        (clk),
      .rst_n      (engine_rst_n),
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
      .read_return(scrub_return),
      .read_data  (word_link),
      .read_single(word_single_error),
      .read_double(word_double_error),
      .read_modify(1'b0)
  );

  // Spoil the next datapath write when the host has armed an injection. The flip sits
  // after the encoder, so the word keeps the check bits of the true data.
  // The arm stays up until the controller sees inject_done, so remember the use.
  reg inject_used_reg;
  reg inject_done_reg;
  wire inject_now = inject_arm && !inject_used_reg && datapath_write;
  wire [BUF_W-1:0] inject_flip = {{(BUF_W - 2) {1'b0}}, inject_double, 1'b1};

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
  wire [CHECK_W-1:0] ram_check;
  wire [WORD_W-1:0] ram_rdata;

  mtm_secded_enc #(
      .DATA_W(BUF_W)
  ) u_encoder (
      .data (ram_data),
      .check(ram_check)
  );

  // Register the granted access, because the link RAM spans many macros
  reg              access_enable_reg;
  reg              access_write_reg;
  reg [ BUF_W-1:0] access_addr_reg;
  reg [WORD_W-1:0] access_word_reg;
  reg [       2:0] access_kind_reg;
  reg [       2:0] read_kind_reg;
  reg [       2:0] word_kind_reg;

  always @(posedge clk) begin
    if (!engine_rst_n) begin
      access_enable_reg <= 1'b0;
      access_kind_reg   <= READ_NONE;
      read_kind_reg     <= READ_NONE;
      word_kind_reg     <= READ_NONE;
    end else begin
      access_enable_reg <= ram_enable;
      access_kind_reg   <= grant_next ? READ_NEXT : (grant_list && !list_access_write) ? READ_LIST :
          grant_walk ? READ_WALK : scrub_read ? READ_SCRUB : READ_NONE;
      read_kind_reg <= access_kind_reg;
      word_kind_reg <= read_kind_reg;
    end
  end

  always @(posedge clk) begin
    access_write_reg <= ram_write;
    access_addr_reg  <= ram_addr;
    access_word_reg  <= scrub_write ? scrub_word :
        {ram_check, ram_data ^ (inject_now ? inject_flip : {BUF_W{1'b0}})};
  end

  // Stage the read word in the RAM, so that each macro output goes straight into a flop
  mtm_ram_sp #(
      .DEPTH  (1 << BUF_W),
      .WIDTH  (WORD_W),
      .OUT_REG(1)
  ) u_link_ram (
      .clk  (clk),
      .en   (access_enable_reg),
      .we   (access_write_reg),
      .addr (access_addr_reg),
      .wdata(access_word_reg),
      .wmask({WORD_W{1'b1}}),
      .rdata(ram_rdata)
  );

  mtm_secded_dec #(
      .DATA_W(BUF_W)
  ) u_decoder (
      .data        (ram_rdata[BUF_W-1:0]),
      .check       (ram_rdata[WORD_W-1:BUF_W]),
      .data_out    (word_link),
      .single_error(word_single_error),
      .double_error(word_double_error)
  );

  assign scrub_return = (word_kind_reg == READ_SCRUB);

  assign list_rsp_valid = (word_kind_reg == READ_LIST);
  assign list_rsp_link  = word_link;
  assign list_rsp_error = word_double_error;

  // Answer next-buffer reads in order
  reg             nb_valid_reg;
  reg [BUF_W-1:0] nb_next_reg;
  reg             nb_error_reg;

  always @(posedge clk) begin
    if (!engine_rst_n) begin
      nb_valid_reg <= 1'b0;
    end else begin
      nb_valid_reg <= (word_kind_reg == READ_NEXT);
    end
  end

  always @(posedge clk) begin
    if (word_kind_reg == READ_NEXT) begin
      nb_next_reg  <= word_link;
      nb_error_reg <= word_double_error;
    end
  end

  assign nb_rsp_valid = nb_valid_reg;
  assign nb_rsp_next  = nb_next_reg;
  assign nb_rsp_error = nb_error_reg;

  // Take returned chains into a small queue, so that no port feeds the list directly
  localparam CHAIN_W = 2 * BUF_W + CNT_W + 1;

  wire             chain_valid;
  wire             chain_ready;
  wire [BUF_W-1:0] chain_head;
  wire [CNT_W-1:0] chain_count;
  wire [BUF_W-1:0] chain_tail;
  wire             chain_direct;
  wire             chain_space;
  wire [      1:0] chain_fill;
  wire             cr_single = (cr_count == {{(CNT_W - 1) {1'b0}}, 1'b1});

  mtm_fifo #(
      .WIDTH(CHAIN_W),
      .DEPTH(2)
  ) u_chain_fifo (
      .clk    (clk),
      .rst_n  (engine_rst_n),
      .s_valid(cr_valid && init_done),
      .s_ready(chain_space),
      .s_data ({cr_head, cr_count, cr_tail_valid ? cr_tail : cr_head, cr_tail_valid || cr_single}),
      .m_valid(chain_valid),
      .m_ready(chain_ready),
      .m_data ({chain_head, chain_count, chain_tail, chain_direct}),
      .count  (chain_fill)
  );

  assign cr_ready = init_done && chain_space;

  // Splice chains with a tail at once, and walk to the tail of the others
  wire walk_take = chain_valid && !chain_direct && !walk_busy_reg;

  // Offer one chain at a time to the free list from registers
  reg offer_valid_reg;
  reg [BUF_W-1:0] offer_head_reg;
  reg [BUF_W-1:0] offer_tail_reg;
  reg [CNT_W-1:0] offer_count_reg;

  wire offer_take = offer_valid_reg && list_in_ready;
  wire offer_free = !offer_valid_reg || offer_take;

  always @(posedge clk) begin
    if (!engine_rst_n) begin
      offer_valid_reg <= 1'b0;
    end else if (offer_free) begin
      offer_valid_reg <= walk_done || (chain_valid && chain_direct);
    end
  end

  always @(posedge clk) begin
    if (offer_free) begin
      offer_head_reg  <= walk_done ? walk_head_reg : chain_head;
      offer_tail_reg  <= walk_done ? walk_at_reg : chain_tail;
      offer_count_reg <= walk_done ? walk_count_reg : chain_count;
    end
  end

  assign chain_ready   = chain_direct ? (!walk_done && offer_free) : !walk_busy_reg;
  assign list_in_valid = offer_valid_reg;
  assign list_in_head  = offer_head_reg;
  assign list_in_tail  = offer_tail_reg;
  assign list_in_count = resize_count(offer_count_reg);

  function [LIST_COUNT_W-1:0] resize_count(input [CNT_W-1:0] count);
    integer index;
    begin
      resize_count = {LIST_COUNT_W{1'b0}};
      for (index = 0; index < CNT_W && index < LIST_COUNT_W; index = index + 1) begin
        resize_count[index] = count[index];
      end
    end
  endfunction

  // Follow one link per read, and drop the chain at an uncorrectable word
  always @(posedge clk) begin
    if (!engine_rst_n) begin
      walk_busy_reg    <= 1'b0;
      walk_done_reg    <= 1'b0;
      walk_reading_reg <= 1'b0;
      walk_head_reg    <= {BUF_W{1'b0}};
      walk_at_reg      <= {BUF_W{1'b0}};
      walk_left_reg    <= {CNT_W{1'b0}};
      walk_count_reg   <= {CNT_W{1'b0}};
    end else begin
      if (walk_take) begin
        walk_busy_reg  <= 1'b1;
        walk_head_reg  <= chain_head;
        walk_at_reg    <= chain_head;
        walk_left_reg  <= chain_count - 1'b1;
        walk_count_reg <= chain_count;
      end else if (walk_done && offer_free) begin
        walk_busy_reg <= 1'b0;
        walk_done_reg <= 1'b0;
      end

      if (grant_walk) begin
        walk_reading_reg <= 1'b1;
      end else if (word_kind_reg == READ_WALK) begin
        walk_reading_reg <= 1'b0;
        if (word_double_error) begin
          walk_busy_reg <= 1'b0;
        end else begin
          walk_at_reg   <= word_link;
          walk_left_reg <= walk_left_reg - 1'b1;
          walk_done_reg <= last_link;
        end
      end
    end
  end

  // Count returned buffers as free until the list takes them or a walk drops them, and
  // count the buffers in the handout queue as free too
  localparam DELTA_W = CNT_W + 3;

  reg [LIST_COUNT_W-1:0] waiting_reg;
  reg [CNT_W-1:0] arrived_reg;
  reg [CNT_W-1:0] dropped_reg;
  reg handed_reg;

  wire walk_drop = (word_kind_reg == READ_WALK) && word_double_error;
  wire handout_push = list_out_valid && list_out_ready;
  wire [CNT_W-1:0] spliced = offer_take ? offer_count_reg : {CNT_W{1'b0}};

  // Add a change a cycle late where its source is a port or the decoder. An arrival still
  // comes before the list can take it, and a late subtraction only overstates the count
  // for a cycle, never above the buffers that exist.
  wire [DELTA_W-1:0] delta = {3'b000, arrived_reg} + {{(DELTA_W - 1) {1'b0}}, handout_push} -
      {3'b000, spliced} - {3'b000, dropped_reg} - {{(DELTA_W - 1) {1'b0}}, handed_reg};

  // Sign-extend or cut the change to the count width, which is exact modulo its size
  function [LIST_COUNT_W-1:0] extend_delta(input [DELTA_W-1:0] change);
    integer index;
    begin
      extend_delta = {LIST_COUNT_W{1'b0}};
      for (index = 0; index < LIST_COUNT_W; index = index + 1) begin
        extend_delta[index] = (index < DELTA_W) ? change[index] : change[DELTA_W-1];
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!engine_rst_n) begin
      arrived_reg <= {CNT_W{1'b0}};
      dropped_reg <= {CNT_W{1'b0}};
      handed_reg  <= 1'b0;
      waiting_reg <= {LIST_COUNT_W{1'b0}};
    end else begin
      arrived_reg <= (cr_valid && cr_ready) ? cr_count : {CNT_W{1'b0}};
      dropped_reg <= walk_drop ? walk_count_reg : {CNT_W{1'b0}};
      handed_reg  <= ab_valid && ab_ready;
      waiting_reg <= waiting_reg + extend_delta(delta);
    end
  end

  assign free_count = list_free_count + waiting_reg;

  // Report a walk stopped by an uncorrectable word
  reg walk_error_reg;
  reg [BUF_W-1:0] walk_error_buffer_reg;

  always @(posedge clk) begin
    if (!engine_rst_n) begin
      walk_error_reg <= 1'b0;
    end else begin
      walk_error_reg <= walk_drop;
    end
  end

  always @(posedge clk) begin
    if (walk_drop) begin
      walk_error_buffer_reg <= walk_at_reg;
    end
  end

  assign walk_error_valid  = walk_error_reg;
  assign walk_error_buffer = walk_error_buffer_reg;

  wire unused_ok = &{1'b0, chain_fill, handout_fill, list_access_fill};

endmodule
