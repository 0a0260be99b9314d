// Free list ownership checker

module mtm_freelist_formal_sva #(
    parameter integer IDX_W        = 8,
    parameter integer COUNT        = 256,
    parameter integer COUNT_W      = 9,
    parameter integer PREFETCH     = 16,
    parameter integer RETURN_DEPTH = 8,
    parameter integer PTR_W        = (PREFETCH > 1) ? $clog2(PREFETCH) : 1,
    parameter integer FILL_W       = $clog2(PREFETCH + 1),
    parameter integer RETURN_W     = $clog2(RETURN_DEPTH + 1)
) (
    input wire               clk,
    input wire               rst_n,
    input wire               init_done,
    input wire               fatal,
    input wire [COUNT_W-1:0] free_count,
    input wire               m_valid,
    input wire               m_ready,
    input wire [  IDX_W-1:0] m_index,
    input wire               s_valid,
    input wire               s_ready,
    input wire [  IDX_W-1:0] s_head,
    input wire [  IDX_W-1:0] s_tail,
    input wire [COUNT_W-1:0] s_count,
    input wire               mem_req_valid,
    input wire               mem_req_ready,
    input wire               mem_req_write,
    input wire [  IDX_W-1:0] mem_req_addr,
    input wire               mem_rsp_valid,

    // List state inside the unit
    input wire                init_busy_reg,
    input wire                threaded_reg,
    input wire                pop_reading_reg,
    input wire [         1:0] held_kind_reg,
    input wire [ COUNT_W-1:0] list_count_reg,
    input wire [ COUNT_W-1:0] free_count_reg,
    input wire [   PTR_W-1:0] prefetch_read_reg,
    input wire [   PTR_W-1:0] prefetch_write_reg,
    input wire [  FILL_W-1:0] prefetch_fill_reg,
    input wire                prefetch_valid_reg,
    input wire                return_push,
    input wire                return_pop,
    input wire [ COUNT_W-1:0] chain_count,
    input wire [RETURN_W-1:0] return_fill
);

  `include "mtm_sva.vh"

  wire m_fire = m_valid && m_ready;
  wire s_fire = s_valid && s_ready;
  wire link_write = mem_req_valid && mem_req_ready && mem_req_write;

  // Count held indexes and mark each one. The middle of a chain is never seen here, so a
  // mark is trusted only until the next chain of three or more comes back.
  integer held_total;
  integer long_returns;
  bit held[COUNT];
  integer held_since[COUNT];
  longint handouts = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      held_total   <= 0;
      long_returns <= 0;
      for (int index = 0; index < COUNT; index++) held[index] <= 1'b0;
    end else begin
      held_total <= held_total + (m_fire ? 1 : 0) - (s_fire ? int'(s_count) : 0);
      if (s_fire) begin
        held[s_head] <= 1'b0;
        held[s_tail] <= 1'b0;
        if (s_count > 2) long_returns <= long_returns + 1;
      end
      if (m_fire) begin
        handouts++;
        held[m_index]       <= 1'b1;
        held_since[m_index] <= long_returns;
      end
    end
  end

  wire handout_held = held[m_index] && held_since[m_index] == long_returns;
  wire write_held = held[mem_req_addr] && held_since[mem_req_addr] == long_returns;

  // Check conservation and exclusive ownership
  free_plus_held :
  assert property (@(posedge clk) disable iff (reset_window)
      init_done && !fatal |-> int'(free_count) + held_total == COUNT);

  no_second_handout :
  assert property (@(posedge clk) disable iff (reset_window) m_fire |-> !handout_held);

  no_write_to_held :
  assert property (@(posedge clk) disable iff (reset_window)
      init_done && link_write |-> !write_held);

  // Count the indexes in the return FIFO
  localparam [1:0] KIND_INIT = 2'd1;
  localparam [1:0] KIND_POP = 2'd2;
  localparam [1:0] KIND_SPLICE = 2'd3;
  integer returned_total;

  always @(posedge clk) begin
    if (!rst_n) begin
      returned_total <= 0;
    end else begin
      returned_total <= returned_total + (return_push ? int'(s_count) : 0) -
          (return_pop ? int'(chain_count) : 0);
    end
  end

  // Check the invariants that close the induction of the proof
  init_flags :
  assert property (@(posedge clk) disable iff (reset_window)
      init_busy_reg == !threaded_reg && (!init_done || threaded_reg));

  empty_during_init :
  assert property (@(posedge clk) disable iff (reset_window)
      !threaded_reg |-> list_count_reg == 0 && prefetch_fill_reg == 0 && return_fill == 0 &&
      free_count_reg == 0 && !pop_reading_reg && held_kind_reg != KIND_POP &&
      held_kind_reg != KIND_SPLICE);

  no_init_after_init :
  assert property (@(posedge clk) disable iff (reset_window)
      threaded_reg |-> held_kind_reg != KIND_INIT);

  prefetch_pointers :
  assert property (@(posedge clk) disable iff (reset_window)
      prefetch_fill_reg <= PREFETCH && prefetch_valid_reg == (prefetch_fill_reg != 0) &&
      int'(prefetch_write_reg) == (int'(prefetch_read_reg) + int'(prefetch_fill_reg)) % PREFETCH);

  held_pop :
  assert property (@(posedge clk) disable iff (reset_window)
      held_kind_reg == KIND_POP |-> !pop_reading_reg && list_count_reg >= 2 &&
      prefetch_fill_reg < PREFETCH);

  held_splice :
  assert property (@(posedge clk) disable iff (reset_window)
      held_kind_reg == KIND_SPLICE |-> return_fill != 0 && list_count_reg != 0);

  reading_list_not_empty :
  assert property (@(posedge clk) disable iff (reset_window)
      pop_reading_reg |-> list_count_reg != 0 && list_count_reg <= COUNT);

  answer_only_when_reading :
  assert property (@(posedge clk) disable iff (reset_window) mem_rsp_valid |-> pop_reading_reg);

  free_count_split :
  assert property (@(posedge clk) disable iff (reset_window)
      threaded_reg |-> int'(free_count_reg) ==
      int'(list_count_reg) + int'(prefetch_fill_reg) + returned_total);

  final $display("mtm_freelist_formal_sva: %0d handouts checked", handouts);

endmodule

bind mtm_freelist mtm_freelist_formal_sva #(
    .IDX_W       (IDX_W),
    .COUNT       (COUNT),
    .COUNT_W     (COUNT_W),
    .PREFETCH    (PREFETCH),
    .RETURN_DEPTH(RETURN_DEPTH)
) u_mtm_freelist_formal_sva (.*);
