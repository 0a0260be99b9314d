// Free list ownership checker

module mtm_freelist_formal_sva #(
    parameter integer IDX_W   = 8,
    parameter integer COUNT   = 256,
    parameter integer COUNT_W = 9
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
    input wire [  IDX_W-1:0] mem_req_addr
);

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
  assert property (@(posedge clk) disable iff (!rst_n)
      init_done && !fatal |-> int'(free_count) + held_total == COUNT);

  no_second_handout :
  assert property (@(posedge clk) disable iff (!rst_n) m_fire |-> !handout_held);

  no_write_to_held :
  assert property (@(posedge clk) disable iff (!rst_n) init_done && link_write |-> !write_held);

  final $display("mtm_freelist_formal_sva: %0d handouts checked", handouts);

endmodule

bind mtm_freelist mtm_freelist_formal_sva #(
    .IDX_W  (IDX_W),
    .COUNT  (COUNT),
    .COUNT_W(COUNT_W)
) u_mtm_freelist_formal_sva (.*);
