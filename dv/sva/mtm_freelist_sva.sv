// Free list checker

module mtm_freelist_sva #(
    parameter integer IDX_W        = 8,
    parameter integer COUNT        = 256,
    parameter integer PREFETCH     = 16,
    parameter integer RETURN_DEPTH = 8,
    parameter integer COUNT_W      = 9,
    parameter integer FILL_W       = 5
) (
    input wire               clk,
    input wire               rst_n,
    input wire               threaded,
    input wire               init_done,
    input wire               fatal,
    input wire [COUNT_W-1:0] free_count,
    input wire               m_valid,
    input wire               m_ready,
    input wire [  IDX_W-1:0] m_index,
    input wire               s_valid,
    input wire               s_ready,
    input wire [COUNT_W-1:0] s_count,
    input wire               mem_req_valid,
    input wire               mem_req_ready,
    input wire               mem_req_write,
    input wire [  IDX_W-1:0] mem_req_addr,
    input wire [  IDX_W-1:0] mem_req_link,
    input wire               mem_rsp_valid,
    input wire [COUNT_W-1:0] list_count,
    input wire [ FILL_W-1:0] prefetch_fill,
    input wire               pop_reading,
    input wire               return_push,
    input wire               return_pop,
    input wire [COUNT_W-1:0] chain_count
);

  `include "mtm_sva.vh"

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (reset_window);

  // Track the indexes waiting in the return FIFO
  reg [COUNT_W+1:0] return_total;
  always @(posedge clk) begin
    if (!rst_n) begin
      return_total <= '0;
    end else begin
      return_total <= return_total + (return_push ? s_count : '0) - (return_pop ? chain_count : '0);
    end
  end

  // Check conservation of indexes
  free_count_conserved :
  assert property (threaded |-> free_count == list_count + prefetch_fill + return_total);

  free_count_in_range :
  assert property (free_count <= COUNT && list_count <= COUNT);

  prefetch_in_range :
  assert property (prefetch_fill <= PREFETCH);

  // Check the ports
  no_transfer_before_threading :
  assert property (!threaded |-> !s_ready && !m_valid && free_count == 0 && !init_done);

  no_transfer_before_init :
  assert property (!init_done |-> !s_ready && !m_valid);

  return_count_valid :
  assert property (s_valid && s_ready |-> s_count != 0 && s_count <= COUNT);

  index_in_range :
  assert property (m_valid |-> m_index < COUNT);

  index_held :
  assert property (m_valid && !m_ready |=> m_valid && $stable(m_index));

  // The link field means nothing on a read
  request_held :
  assert property (mem_req_valid && !mem_req_ready |=> mem_req_valid && $stable(
      {mem_req_write, mem_req_addr}
  ) && (!mem_req_write || $stable(
      mem_req_link
  )));

  request_in_range :
  assert property (mem_req_valid |-> mem_req_addr < COUNT);

  one_read_outstanding :
  assert property (pop_reading |-> !(mem_req_valid && !mem_req_write));

  no_stray_response :
  assert property (mem_rsp_valid && init_done |-> pop_reading);

  broken_list_abandoned :
  assert property ($rose(fatal) |-> list_count == 0);

  fatal_kept :
  assert property (fatal |=> fatal);

  // Cover the interesting states
  list_emptied :
  cover property (init_done && list_count == 0 && prefetch_fill == 0);

  prefetch_filled :
  cover property (prefetch_fill == PREFETCH);

  return_and_pop_together :
  cover property (s_valid && s_ready && m_valid && m_ready);

  list_rebuilt_after_fatal :
  cover property (fatal && list_count > 1);

endmodule

bind mtm_freelist mtm_freelist_sva #(
    .IDX_W       (IDX_W),
    .COUNT       (COUNT),
    .PREFETCH    (PREFETCH),
    .RETURN_DEPTH(RETURN_DEPTH),
    .COUNT_W     (COUNT_W),
    .FILL_W      (FILL_W)
) u_mtm_freelist_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .threaded     (threaded_reg),
    .init_done    (init_done),
    .fatal        (fatal),
    .free_count   (free_count),
    .m_valid      (m_valid),
    .m_ready      (m_ready),
    .m_index      (m_index),
    .s_valid      (s_valid),
    .s_ready      (s_ready),
    .s_count      (s_count),
    .mem_req_valid(mem_req_valid),
    .mem_req_ready(mem_req_ready),
    .mem_req_write(mem_req_write),
    .mem_req_addr (mem_req_addr),
    .mem_req_link (mem_req_link),
    .mem_rsp_valid(mem_rsp_valid),
    .list_count   (list_count_reg),
    .prefetch_fill(prefetch_fill_reg),
    .pop_reading  (pop_reading_reg),
    .return_push  (return_push),
    .return_pop   (return_pop),
    .chain_count  (chain_count)
);
