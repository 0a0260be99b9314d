// Free list threaded through a link RAM

module mtm_freelist #(
    parameter integer IDX_W        = 8,
    parameter integer COUNT        = 1 << IDX_W,
    parameter integer PREFETCH     = 16,
    parameter integer RETURN_DEPTH = 8,
    parameter integer COUNT_W      = IDX_W + 1
) (
    input  wire               clk,
    input  wire               rst_n,
    output wire               init_done,
    output wire               fatal,
    output wire [COUNT_W-1:0] free_count,
    output wire               m_valid,
    input  wire               m_ready,
    output wire [  IDX_W-1:0] m_index,
    input  wire               s_valid,
    output wire               s_ready,
    input  wire [  IDX_W-1:0] s_head,
    input  wire [  IDX_W-1:0] s_tail,
    input  wire [COUNT_W-1:0] s_count,
    output wire               mem_req_valid,
    input  wire               mem_req_ready,
    output wire               mem_req_write,
    output wire [  IDX_W-1:0] mem_req_addr,
    output wire [  IDX_W-1:0] mem_req_link,
    input  wire               mem_rsp_valid,
    input  wire [  IDX_W-1:0] mem_rsp_link,
    input  wire               mem_rsp_error
);

  localparam integer PTR_W = (PREFETCH > 1) ? $clog2(PREFETCH) : 1;
  localparam integer FILL_W = $clog2(PREFETCH + 1);
  localparam integer CHAIN_W = 2 * IDX_W + COUNT_W;
  localparam integer RETURN_COUNT_W = $clog2(RETURN_DEPTH + 1);

  localparam integer LAST_INDEX_INT = COUNT - 1;
  localparam integer LAST_SLOT_INT = PREFETCH - 1;
  localparam [IDX_W-1:0] LAST_INDEX = LAST_INDEX_INT[IDX_W-1:0];
  localparam [COUNT_W-1:0] FULL_COUNT = COUNT[COUNT_W-1:0];
  localparam [PTR_W-1:0] LAST_SLOT = LAST_SLOT_INT[PTR_W-1:0];
  localparam [FILL_W-1:0] PREFETCH_FULL = PREFETCH[FILL_W-1:0];
  localparam [FILL_W-1:0] PREFETCH_ONE_LEFT = LAST_SLOT_INT[FILL_W-1:0];

  // Memory request kinds
  localparam [1:0] KIND_NONE = 2'd0;
  localparam [1:0] KIND_INIT = 2'd1;
  localparam [1:0] KIND_POP = 2'd2;
  localparam [1:0] KIND_SPLICE = 2'd3;

  // List state
  reg init_busy_reg;
  reg threaded_reg;
  reg init_done_reg;
  reg [IDX_W-1:0] init_index_reg;
  reg fatal_reg;
  reg [IDX_W-1:0] head_reg;
  reg [IDX_W-1:0] tail_reg;
  reg [COUNT_W-1:0] list_count_reg;
  reg pop_reading_reg;
  reg [1:0] held_kind_reg;
  reg prefer_splice_reg;
  reg [COUNT_W-1:0] free_count_reg;

  // Prefetch FIFO, which takes up to two indexes a cycle
  reg [IDX_W-1:0] prefetch_slot[0:PREFETCH-1];
  reg [PTR_W-1:0] prefetch_write_reg;
  reg [PTR_W-1:0] prefetch_read_reg;
  reg [FILL_W-1:0] prefetch_fill_reg;
  reg prefetch_valid_reg;

  // Return FIFO of whole chains
  wire return_push;
  wire return_s_ready;
  wire return_valid;
  wire return_pop;
  wire [CHAIN_W-1:0] return_chain;
  // Only the bound checker reads the fill of the return FIFO
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RETURN_COUNT_W-1:0] return_fill;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [IDX_W-1:0] chain_head = return_chain[CHAIN_W-1-:IDX_W];
  wire [IDX_W-1:0] chain_tail = return_chain[COUNT_W+:IDX_W];
  wire [COUNT_W-1:0] chain_count = return_chain[COUNT_W-1:0];

  wire running = threaded_reg;
  wire list_empty = (list_count_reg == {COUNT_W{1'b0}});
  wire list_single = (list_count_reg == {{(COUNT_W - 1) {1'b0}}, 1'b1});
  wire prefetch_room = (prefetch_fill_reg != PREFETCH_FULL);
  wire recycle_room = prefetch_room && (prefetch_fill_reg != PREFETCH_ONE_LEFT);

  // Choose the memory request, and hold it until it is granted
  wire want_pop = running && !pop_reading_reg && !list_empty && !list_single && prefetch_room;
  wire want_splice = running && return_valid && !list_empty;
  reg [1:0] kind;

  always @(*) begin
    if (held_kind_reg != KIND_NONE) begin
      kind = held_kind_reg;
    end else if (init_busy_reg) begin
      kind = KIND_INIT;
    end else if (want_pop && want_splice) begin
      kind = prefer_splice_reg ? KIND_SPLICE : KIND_POP;
    end else if (want_pop) begin
      kind = KIND_POP;
    end else if (want_splice) begin
      kind = KIND_SPLICE;
    end else begin
      kind = KIND_NONE;
    end
  end

  wire grant = mem_req_ready && (kind != KIND_NONE);
  wire init_grant = grant && (kind == KIND_INIT);
  wire pop_grant = grant && (kind == KIND_POP);
  wire splice_grant = grant && (kind == KIND_SPLICE);
  wire init_last = init_grant && (init_index_reg == LAST_INDEX);

  assign mem_req_valid = (kind != KIND_NONE);
  assign mem_req_write = (kind != KIND_POP);
  assign mem_req_addr = (kind == KIND_INIT) ? init_index_reg :
      (kind == KIND_POP) ? head_reg : tail_reg;
  assign mem_req_link = (kind == KIND_INIT) ? init_index_reg + 1'b1 : chain_head;

  // Steps that need no memory access
  wire pop_last = running && !pop_reading_reg && list_single && prefetch_room &&
      (kind != KIND_SPLICE);
  wire splice_empty = running && return_valid && list_empty;
  wire pop_answer = pop_reading_reg && mem_rsp_valid;
  wire pop_broken = pop_answer && mem_rsp_error;

  // Give up the rest of a broken list, with a chain spliced onto it in the same cycle
  wire [COUNT_W-1:0] abandoned = !pop_broken ? {COUNT_W{1'b0}} :
      splice_grant ? list_count_reg + chain_count : list_count_reg;

  // Take returns, and recycle a single index straight into the prefetch FIFO
  wire s_fire = s_valid && s_ready;
  wire single = (s_count == {{(COUNT_W - 1) {1'b0}}, 1'b1});
  wire recycle = s_fire && single && recycle_room;
  wire m_fire = m_valid && m_ready;

  assign s_ready = init_done_reg && return_s_ready;
  assign return_push = s_fire && !recycle;
  assign return_pop = splice_grant || splice_empty;

  mtm_fifo #(
      .WIDTH(CHAIN_W),
      .DEPTH(RETURN_DEPTH)
  ) u_return_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(return_push),
      .s_ready(return_s_ready),
      .s_data ({s_head, s_tail, s_count}),
      .m_valid(return_valid),
      .m_ready(return_pop),
      .m_data (return_chain),
      .count  (return_fill)
  );

  // Walk the list
  always @(posedge clk) begin
    if (!rst_n) begin
      init_busy_reg     <= 1'b1;
      threaded_reg      <= 1'b0;
      init_done_reg     <= 1'b0;
      init_index_reg    <= {IDX_W{1'b0}};
      fatal_reg         <= 1'b0;
      head_reg          <= {IDX_W{1'b0}};
      tail_reg          <= {IDX_W{1'b0}};
      list_count_reg    <= {COUNT_W{1'b0}};
      pop_reading_reg   <= 1'b0;
      held_kind_reg     <= KIND_NONE;
      prefer_splice_reg <= 1'b0;
    end else begin
      held_kind_reg <= (mem_req_valid && !mem_req_ready) ? kind : KIND_NONE;

      // Thread every index during initialization
      if (init_grant) begin
        init_index_reg <= init_index_reg + 1'b1;
      end
      if (init_last) begin
        init_busy_reg  <= 1'b0;
        threaded_reg   <= 1'b1;
        head_reg       <= {IDX_W{1'b0}};
        tail_reg       <= LAST_INDEX;
        list_count_reg <= FULL_COUNT;
      end

      // Take the head, then learn the next one from the link read
      if (pop_grant) begin
        list_count_reg  <= list_count_reg - 1'b1;
        pop_reading_reg <= 1'b1;
      end
      if (pop_last) begin
        list_count_reg <= {COUNT_W{1'b0}};
      end
      if (pop_answer) begin
        pop_reading_reg <= 1'b0;
        if (!mem_rsp_error) begin
          head_reg <= mem_rsp_link;
        end
      end

      // Report done only once the first head has been read, so that a broken first
      // word is fatal before any user can take an index
      if (pop_answer || pop_last) begin
        init_done_reg <= 1'b1;
      end

      // Append a returned chain
      if (splice_grant) begin
        tail_reg       <= chain_tail;
        list_count_reg <= list_count_reg + chain_count;
      end
      if (splice_empty) begin
        head_reg       <= chain_head;
        tail_reg       <= chain_tail;
        list_count_reg <= chain_count;
      end

      // Start a new list from the returns that follow a broken link
      if (pop_broken) begin
        fatal_reg      <= 1'b1;
        list_count_reg <= {COUNT_W{1'b0}};
      end

      // Alternate between pops and splices when both wait
      if (pop_grant) begin
        prefer_splice_reg <= 1'b1;
      end else if (splice_grant) begin
        prefer_splice_reg <= 1'b0;
      end
    end
  end

  // Push popped and recycled indexes
  wire list_push = pop_grant || pop_last;
  wire [PTR_W-1:0] write_plus_one = (prefetch_write_reg == LAST_SLOT) ? {PTR_W{1'b0}} :
      prefetch_write_reg + 1'b1;
  wire [PTR_W-1:0] write_plus_two = (write_plus_one == LAST_SLOT) ? {PTR_W{1'b0}} :
      write_plus_one + 1'b1;
  wire [PTR_W-1:0] read_plus_one = (prefetch_read_reg == LAST_SLOT) ? {PTR_W{1'b0}} :
      prefetch_read_reg + 1'b1;
  wire [FILL_W-1:0] push_total = {{(FILL_W - 1) {1'b0}}, list_push} +
      {{(FILL_W - 1) {1'b0}}, recycle};
  wire [FILL_W-1:0] prefetch_fill_next = prefetch_fill_reg + push_total -
      {{(FILL_W - 1) {1'b0}}, m_fire};

  always @(posedge clk) begin
    if (!rst_n) begin
      prefetch_write_reg <= {PTR_W{1'b0}};
      prefetch_read_reg  <= {PTR_W{1'b0}};
      prefetch_fill_reg  <= {FILL_W{1'b0}};
      prefetch_valid_reg <= 1'b0;
    end else begin
      if (list_push && recycle) begin
        prefetch_write_reg <= write_plus_two;
      end else if (list_push || recycle) begin
        prefetch_write_reg <= write_plus_one;
      end
      if (m_fire) begin
        prefetch_read_reg <= read_plus_one;
      end
      prefetch_fill_reg  <= prefetch_fill_next;
      prefetch_valid_reg <= (prefetch_fill_next != {FILL_W{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (list_push) begin
      prefetch_slot[prefetch_write_reg] <= head_reg;
    end
    if (recycle) begin
      prefetch_slot[list_push?write_plus_one : prefetch_write_reg] <= s_head;
    end
  end

  // Count every index not held by a user
  always @(posedge clk) begin
    if (!rst_n) begin
      free_count_reg <= {COUNT_W{1'b0}};
    end else if (init_last) begin
      free_count_reg <= FULL_COUNT;
    end else begin
      free_count_reg <= free_count_reg + (s_fire ? s_count : {COUNT_W{1'b0}}) -
          {{(COUNT_W - 1) {1'b0}}, m_fire} - abandoned;
    end
  end

  assign init_done = init_done_reg;
  assign fatal = fatal_reg;
  assign free_count = free_count_reg;
  assign m_valid = prefetch_valid_reg && init_done_reg;
  assign m_index = prefetch_slot[prefetch_read_reg];

endmodule
