// Free list proof harness

module mtm_freelist_formal #(
    parameter integer IDX_W        = 4,
    parameter integer PREFETCH     = 4,
    parameter integer RETURN_DEPTH = 2,
    parameter integer INVARIANTS   = 1
) (
    input wire             clk,
    input wire             take,
    input wire             grant,
    input wire             answer,
    input wire             add,
    input wire [IDX_W-1:0] pick,
    input wire             offer
);

  localparam integer COUNT = 1 << IDX_W;
  localparam integer COUNT_W = IDX_W + 1;

  // Hold reset in the first cycle
  reg rst_n = 1'b0;
  always @(posedge clk) begin
    rst_n <= 1'b1;
  end

  wire               init_done;
  wire               fatal;
  wire [COUNT_W-1:0] free_count;
  wire               m_valid;
  wire [  IDX_W-1:0] m_index;
  wire               s_ready;
  wire               mem_req_valid;
  wire               mem_req_write;
  wire [  IDX_W-1:0] mem_req_addr;
  wire [  IDX_W-1:0] mem_req_link;

  reg                offering_reg;
  reg  [  IDX_W-1:0] chain_head_reg;
  reg  [  IDX_W-1:0] chain_tail_reg;
  reg  [COUNT_W-1:0] chain_count_reg;
  reg                pending_reg;
  reg  [  IDX_W-1:0] pending_link_reg;

  mtm_freelist #(
      .IDX_W       (IDX_W),
      .COUNT       (COUNT),
      .PREFETCH    (PREFETCH),
      .RETURN_DEPTH(RETURN_DEPTH)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (init_done),
      .fatal        (fatal),
      .free_count   (free_count),
      .m_valid      (m_valid),
      .m_ready      (take),
      .m_index      (m_index),
      .s_valid      (offering_reg),
      .s_ready      (s_ready),
      .s_head       (chain_head_reg),
      .s_tail       (chain_tail_reg),
      .s_count      (chain_count_reg),
      .mem_req_valid(mem_req_valid),
      .mem_req_ready(grant),
      .mem_req_write(mem_req_write),
      .mem_req_addr (mem_req_addr),
      .mem_req_link (mem_req_link),
      .mem_rsp_valid(pending_reg && answer),
      .mem_rsp_link (pending_link_reg),
      .mem_rsp_error(1'b0)
  );

  wire m_fire = m_valid && take;
  wire s_fire = offering_reg && s_ready;
  wire mem_fire = mem_req_valid && grant;

  // Keep the link RAM, answering each read on a later cycle
  reg [IDX_W-1:0] link[0:COUNT-1];
  reg [COUNT-1:0] held_reg;
  reg [COUNT-1:0] member_reg;
  wire chain_add = rst_n && init_done && add && !offering_reg && held_reg[pick] &&
      !member_reg[pick];

  always @(posedge clk) begin
    if (mem_fire && mem_req_write) begin
      link[mem_req_addr] <= mem_req_link;
    end
    if (chain_add && chain_count_reg != 0) begin
      link[chain_tail_reg] <= pick;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= 1'b0;
    end else if (mem_fire && !mem_req_write) begin
      pending_reg      <= 1'b1;
      pending_link_reg <= link[mem_req_addr];
    end else if (answer) begin
      pending_reg <= 1'b0;
    end
  end

  // Hold indexes, link some of them into a chain and return it
  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg        <= {COUNT{1'b0}};
      member_reg      <= {COUNT{1'b0}};
      offering_reg    <= 1'b0;
      chain_count_reg <= {COUNT_W{1'b0}};
    end else begin
      if (m_fire) begin
        held_reg[m_index] <= 1'b1;
      end
      if (chain_add) begin
        member_reg[pick] <= 1'b1;
        chain_tail_reg   <= pick;
        chain_count_reg  <= chain_count_reg + 1'b1;
        if (chain_count_reg == 0) begin
          chain_head_reg <= pick;
        end
      end
      if (offer && chain_count_reg != 0) begin
        offering_reg <= 1'b1;
      end
      if (s_fire) begin
        held_reg        <= (held_reg & ~member_reg) | (m_fire ? ({{(COUNT - 1) {1'b0}}, 1'b1} << m_index) : {COUNT{1'b0}});
        member_reg <= {COUNT{1'b0}};
        offering_reg <= 1'b0;
        chain_count_reg <= {COUNT_W{1'b0}};
      end
    end
  end

  // Show how far the depth reaches: an index handed out again, a long chain returned
  reg [COUNT-1:0] handed_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      handed_reg <= {COUNT{1'b0}};
    end else if (m_fire) begin
      handed_reg[m_index] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cover (m_fire && handed_reg[m_index]);
      cover (s_fire && chain_count_reg >= 3);
    end
  end

  // Count the held indexes
  reg [COUNT_W-1:0] held_count;
  integer index;
  always @(*) begin
    held_count = {COUNT_W{1'b0}};
    for (index = 0; index < COUNT; index = index + 1) begin
      held_count = held_count + held_reg[index];
    end
  end

  // Show that the depth reaches a state with every index held
  always @(posedge clk) begin
    if (rst_n) begin
      cover (held_count == COUNT);
    end
  end

  // Follow the free list state, whose true head a pending pop has already taken
  localparam integer PTR_W = $clog2(PREFETCH);
  localparam integer FILL_W = $clog2(PREFETCH + 1);
  localparam integer CHAIN_W = 2 * IDX_W + COUNT_W;
  localparam [1:0] KIND_NONE = 2'd0;
  localparam [1:0] KIND_INIT = 2'd1;
  localparam [1:0] KIND_POP = 2'd2;
  localparam [1:0] KIND_SPLICE = 2'd3;

  wire               init_busy = u_dut.init_busy_reg;
  wire               threaded = u_dut.threaded_reg;
  wire [  IDX_W-1:0] init_index = u_dut.init_index_reg;
  wire               pop_reading = u_dut.pop_reading_reg;
  wire [        1:0] held_kind = u_dut.held_kind_reg;
  wire [  IDX_W-1:0] list_head = pop_reading ? pending_link_reg : u_dut.head_reg;
  wire [  IDX_W-1:0] list_tail = u_dut.tail_reg;
  wire [COUNT_W-1:0] list_count = u_dut.list_count_reg;
  wire [  PTR_W-1:0] prefetch_read = u_dut.prefetch_read_reg;
  wire [  PTR_W-1:0] prefetch_write = u_dut.prefetch_write_reg;
  wire [ FILL_W-1:0] prefetch_fill = u_dut.prefetch_fill_reg;
  wire               prefetch_valid = u_dut.prefetch_valid_reg;
  wire               return_read = u_dut.u_return_fifo.read_ptr;
  wire               return_write = u_dut.u_return_fifo.write_ptr;
  wire [        1:0] return_fill = u_dut.u_return_fifo.count;
  wire               return_full = u_dut.u_return_fifo.full;
  wire               return_valid = u_dut.u_return_fifo.filled;
  wire [CHAIN_W-1:0] return_slot                                 [0:1];
  assign return_slot[0] = u_dut.u_return_fifo.slot[0];
  assign return_slot[1] = u_dut.u_return_fifo.slot[1];

  // Keep the order of the list, of each returned chain and of the chain being built
  reg  [  IDX_W-1:0] list_order                                  [0:COUNT-1];
  reg  [  IDX_W-1:0] return_order                                [0:1][0:COUNT-1];
  reg  [  IDX_W-1:0] chain_order                                 [0:COUNT-1];
  wire [CHAIN_W-1:0] return_first = return_slot[return_read];
  wire [COUNT_W-1:0] first_count = return_first[COUNT_W-1:0];
  wire [  IDX_W-1:0] list_shift = list_count[IDX_W-1:0];
  integer position;

  always @(posedge clk) begin
    for (position = 0; position < COUNT; position = position + 1) begin
      if (u_dut.init_last) begin
        list_order[position] <= position;
      end else if (u_dut.pop_grant || u_dut.pop_last) begin
        list_order[position] <= list_order[(position+1)%COUNT];
      end else if (u_dut.splice_empty) begin
        list_order[position] <= return_order[return_read][position];
      end else if (u_dut.splice_grant && position >= list_count) begin
        list_order[position] <= return_order[return_read][position[IDX_W-1:0]-list_shift];
      end
      if (u_dut.return_push) begin
        return_order[return_write][position] <= chain_order[position];
      end
    end
    if (chain_add) begin
      chain_order[chain_count_reg[IDX_W-1:0]] <= pick;
    end
  end

  // Keep the place of each index and its rank there
  localparam [2:0] AT_USER = 3'd0;
  localparam [2:0] AT_CHAIN = 3'd1;
  localparam [2:0] AT_LIST = 3'd2;
  localparam [2:0] AT_PREFETCH = 3'd3;
  localparam [2:0] AT_RETURN = 3'd4;

  reg  [        2:0] place         [0:COUNT-1];
  reg  [  IDX_W-1:0] rank_of       [0:COUNT-1];
  wire [  PTR_W-1:0] recycle_slot = u_dut.list_push ? u_dut.write_plus_one : prefetch_write;
  wire               list_pop = u_dut.pop_grant || u_dut.pop_last;
  wire [        1:0] return_live = {
    return_read ? return_fill != 0 : return_fill == 2, return_read ? return_fill == 2 : return_fill != 0
  };
  wire [COUNT_W-1:0] second_count = return_slot[!return_read][COUNT_W-1:0];
  wire [       31:0] returned_count = (return_fill == 0) ? 0 :
      (return_fill == 1) ? first_count : first_count + second_count;
  integer index_at;

  always @(posedge clk) begin
    for (index_at = 0; index_at < COUNT; index_at = index_at + 1) begin
      if (u_dut.init_last) begin
        place[index_at]   <= AT_LIST;
        rank_of[index_at] <= index_at;
      end else begin
        case (place[index_at][2:1])
          2'd0: begin
            if (place[index_at][0] && s_fire) begin
              if (u_dut.recycle) begin
                place[index_at]   <= AT_PREFETCH;
                rank_of[index_at] <= recycle_slot;
              end else begin
                place[index_at] <= {2'b10, return_write};
              end
            end else if (!place[index_at][0] && chain_add && pick == index_at) begin
              place[index_at]   <= AT_CHAIN;
              rank_of[index_at] <= chain_count_reg[IDX_W-1:0];
            end
          end
          2'd1: begin
            if (!place[index_at][0] && list_pop) begin
              if (rank_of[index_at] == 0) begin
                place[index_at]   <= AT_PREFETCH;
                rank_of[index_at] <= prefetch_write;
              end else begin
                rank_of[index_at] <= rank_of[index_at] - 1'b1;
              end
            end else if (place[index_at][0] && m_fire && m_index == index_at) begin
              place[index_at] <= AT_USER;
            end
          end
          default: begin
            if (place[index_at][0] == return_read && u_dut.splice_empty) begin
              place[index_at] <= AT_LIST;
            end else if (place[index_at][0] == return_read && u_dut.splice_grant) begin
              place[index_at]   <= AT_LIST;
              rank_of[index_at] <= rank_of[index_at] + list_shift;
            end
          end
        endcase
      end
    end
  end

  function automatic [COUNT_W-1:0] population(input [COUNT-1:0] members);
    integer bit_index;
    begin
      population = {COUNT_W{1'b0}};
      for (bit_index = 0; bit_index < COUNT; bit_index = bit_index + 1) begin
        population = population + members[bit_index];
      end
    end
  endfunction

  // Check the invariants that close the induction. They are checked in the same cycle
  // rather than at the clock edge, so that one step of induction assumes them all.
  integer rank;
  integer side;
  integer index_check;
  reg [PTR_W-1:0] slot;
  reg [PTR_W-1:0] offset;
  reg [IDX_W-1:0] here;

  always @(*) begin
    if (rst_n && INVARIANTS != 0) begin
      assert (!u_dut.fatal_reg);
      assert (init_busy == !threaded);
      assert (!init_done || threaded);
      assert (pending_reg == pop_reading);
      assert (prefetch_fill <= PREFETCH);
      assert (prefetch_valid == (prefetch_fill != 0));
      assert (prefetch_write == prefetch_read + prefetch_fill[PTR_W-1:0]);
      assert (return_fill <= 2);
      assert (return_write == (return_read ^ return_fill[0]));
      assert (return_full == (return_fill == 2));
      assert (return_valid == (return_fill != 0));
      assert (chain_count_reg == population(member_reg));
      assert ((member_reg & ~held_reg) == 0);
      assert (!offering_reg || chain_count_reg != 0);
      assert (chain_count_reg <= COUNT);

      if (!init_done) begin
        assert (held_reg == 0 && !offering_reg && chain_count_reg == 0);
      end

      if (!threaded) begin
        assert (held_kind == KIND_NONE || held_kind == KIND_INIT);
        assert (list_count == 0 && prefetch_fill == 0 && return_fill == 0);
        assert (!pop_reading && u_dut.free_count_reg == 0);
        assert (held_reg == 0 && !offering_reg && chain_count_reg == 0);
        for (rank = 0; rank < COUNT - 1; rank = rank + 1) begin
          if (rank < init_index) begin
            assert (link[rank] == rank + 1);
          end
        end
      end else begin
        assert (held_kind != KIND_INIT);
        if (held_kind == KIND_POP) begin
          assert (!pop_reading && list_count >= 2 && prefetch_fill < PREFETCH);
        end
        if (held_kind == KIND_SPLICE) begin
          assert (return_valid && list_count != 0);
        end
        assert (list_count <= COUNT);
        assert (!pop_reading || list_count != 0);
        for (side = 0; side < 2; side = side + 1) begin
          if (return_live[side]) begin
            assert (return_slot[side][COUNT_W-1:0] != 0);
            assert (return_slot[side][COUNT_W-1:0] <= COUNT);
          end
        end
        assert (u_dut.free_count_reg == list_count + prefetch_fill + returned_count);
        assert (list_count + prefetch_fill + returned_count + held_count == COUNT);
        assert (u_dut.free_count_reg + held_count == COUNT);

        // Check that every index sits at its rank in exactly one place
        for (index_check = 0; index_check < COUNT; index_check = index_check + 1) begin
          here = rank_of[index_check];
          assert (place[index_check] <= AT_RETURN + 1);
          assert (held_reg[index_check] == (place[index_check] <= AT_CHAIN));
          assert (member_reg[index_check] == (place[index_check] == AT_CHAIN));
          if (place[index_check] == AT_CHAIN) begin
            assert (here < chain_count_reg && chain_order[here] == index_check);
          end
          if (place[index_check] == AT_LIST) begin
            assert (here < list_count && list_order[here] == index_check);
          end
          if (place[index_check] == AT_PREFETCH) begin
            offset = here[PTR_W-1:0] - prefetch_read;
            assert (here < PREFETCH && offset < prefetch_fill);
            assert (u_dut.prefetch_slot[here[PTR_W-1:0]] == index_check);
          end
          for (side = 0; side < 2; side = side + 1) begin
            if (place[index_check] == AT_RETURN + side) begin
              assert (return_live[side] && here < return_slot[side][COUNT_W-1:0]);
              assert (return_order[side][here] == index_check);
            end
          end
        end

        // Check that each rank holds an index placed there, linked to the next rank
        for (rank = 0; rank < COUNT; rank = rank + 1) begin
          if (rank < chain_count_reg) begin
            assert (place[chain_order[rank]] == AT_CHAIN && rank_of[chain_order[rank]] == rank);
          end
          if (rank < list_count) begin
            assert (place[list_order[rank]] == AT_LIST && rank_of[list_order[rank]] == rank);
            if (rank == 0) begin
              assert (list_order[rank] == list_head);
            end
            if (rank + 1 == list_count) begin
              assert (list_order[rank] == list_tail);
            end else begin
              assert (link[list_order[rank]] == list_order[(rank+1)%COUNT]);
            end
          end
          for (side = 0; side < 2; side = side + 1) begin
            if (return_live[side] && rank < return_slot[side][COUNT_W-1:0]) begin
              assert (place[return_order[side][rank]] == AT_RETURN + side);
              assert (rank_of[return_order[side][rank]] == rank);
              if (rank == 0) begin
                assert (return_order[side][rank] == return_slot[side][CHAIN_W-1-:IDX_W]);
              end
              if (rank + 1 == return_slot[side][COUNT_W-1:0]) begin
                assert (return_order[side][rank] == return_slot[side][COUNT_W+:IDX_W]);
              end else begin
                assert (link[return_order[side][rank]] == return_order[side][(rank+1)%COUNT]);
              end
            end
          end
        end
        for (rank = 0; rank < PREFETCH; rank = rank + 1) begin
          slot = prefetch_read + rank[PTR_W-1:0];
          if (rank < prefetch_fill) begin
            assert (place[u_dut.prefetch_slot[slot]] == AT_PREFETCH);
            assert (rank_of[u_dut.prefetch_slot[slot]] == slot);
          end
        end
      end
    end
  end

  // Check the chain being built in its order
  integer chain_rank;
  always @(*) begin
    if (rst_n && INVARIANTS != 0) begin
      for (chain_rank = 0; chain_rank < COUNT; chain_rank = chain_rank + 1) begin
        if (chain_rank < chain_count_reg) begin
          if (chain_rank == 0) begin
            assert (chain_order[chain_rank] == chain_head_reg);
          end
          if (chain_rank + 1 == chain_count_reg) begin
            assert (chain_order[chain_rank] == chain_tail_reg);
          end else begin
            assert (link[chain_order[chain_rank]] == chain_order[(chain_rank+1)%COUNT]);
          end
        end
      end
    end
  end

  // Check ownership
  always @(posedge clk) begin
    if (rst_n) begin
      if (init_done) begin
        assert (free_count + held_count == COUNT);
      end
      if (m_fire) begin
        assert (!held_reg[m_index]);
      end
      if (init_done && mem_fire && mem_req_write) begin
        assert (!held_reg[mem_req_addr]);
      end
      assert (!fatal);
    end
  end

endmodule
