// FIFO checker

module mtm_fifo_sva #(
    parameter integer WIDTH   = 32,
    parameter integer DEPTH   = 4,
    parameter integer COUNT_W = 3,
    parameter integer LATENCY = 0
) (
    input wire               clk,
    input wire               rst_n,
    input wire               s_valid,
    input wire               s_ready,
    input wire               m_valid,
    input wire               m_ready,
    input wire [  WIDTH-1:0] m_data,
    input wire [COUNT_W-1:0] count
);

  `include "mtm_sva.vh"

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (reset_window);

  // Check occupancy
  no_push_when_full :
  assert property (s_valid && s_ready |-> count < DEPTH);

  no_pop_when_empty :
  assert property (m_valid |-> count != 0);

  count_in_range :
  assert property (count <= DEPTH);

  // A FIFO in RAM shows a word three cycles after its push, so only a flop FIFO's head
  // follows the count at once
  generate
    if (LATENCY == 0) begin : g_flops
      valid_matches_count :
      assert property (m_valid == (count != 0));
    end else begin : g_ram
      valid_follows_count :
      assert property (count != 0 |-> ##[0:LATENCY] m_valid);
    end
  endgenerate

  ready_matches_count :
  assert property (s_ready == (count < DEPTH));

  // Check the output side
  output_held :
  assert property (m_valid && !m_ready |=> m_valid && $stable(m_data));

  output_known :
  assert property (m_valid |-> !$isunknown(m_data));

  // Cover full and simultaneous traffic
  full_seen :
  cover property (count == DEPTH);

  push_pop_when_full_seen :
  cover property (count == DEPTH && m_valid && m_ready);

  push_pop_seen :
  cover property (s_valid && s_ready && m_valid && m_ready);

endmodule

bind mtm_fifo mtm_fifo_sva #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_mtm_fifo_sva (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .count  (count)
);

bind mtm_fifo_ram mtm_fifo_sva #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W),
    .LATENCY(3)
) u_mtm_fifo_ram_sva (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .count  (count)
);
