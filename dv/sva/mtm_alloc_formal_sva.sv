// Buffer ownership checker

module mtm_alloc_formal_sva #(
    parameter BUF_W = 15
) (
    input wire             clk,
    input wire             rst_n,
    input wire             dp_rst,
    input wire             init_done,
    input wire             fatal,
    input wire [  BUF_W:0] free_count,
    input wire             ab_valid,
    input wire             ab_ready,
    input wire [BUF_W-1:0] ab_buffer,
    input wire             lw_valid,
    input wire             lw_ready,
    input wire [BUF_W-1:0] lw_buffer,
    input wire [BUF_W-1:0] lw_next,
    input wire             cr_valid,
    input wire             cr_ready,
    input wire [BUF_W-1:0] cr_head,
    input wire [      5:0] cr_count,
    input wire             nb_req_valid,
    input wire             nb_req_ready,
    input wire [BUF_W-1:0] nb_req_buffer,
    input wire             nb_rsp_valid,
    input wire [BUF_W-1:0] nb_rsp_next,
    input wire             nb_rsp_error,
    input wire             walk_drop
);

  `include "mtm_sva.vh"

  localparam TOTAL = 1 << BUF_W;

  wire ab_fire = ab_valid && ab_ready;
  wire lw_fire = lw_valid && lw_ready;
  wire cr_fire = cr_valid && cr_ready;
  wire nb_fire = nb_req_valid && nb_req_ready;
  wire in_reset = reset_window || dp_rst;

  // Follow the buffers that users hold, and the links they wrote, so that a returned chain
  // can be walked to clear every buffer in it
  bit held[TOTAL];
  reg [BUF_W-1:0] link[TOTAL];
  int held_total;
  int held_lag;
  bit counting;
  bit dropped;
  reg [BUF_W-1:0] expected[$];
  longint handouts = 0;

  // Judge each event before the tables change, and check the verdict a cycle later. The
  // free count is compared with the buffers held a cycle earlier, because the allocator
  // registers handouts and returns before it counts them. A chain dropped by the tail walk
  // is neither free nor held, so the count is no longer checked after one.
  reg handout_seen_reg;
  reg handout_ok_reg;
  reg return_seen_reg;
  reg return_ok_reg;
  reg read_seen_reg;
  reg read_ok_reg;
  reg count_seen_reg;
  reg count_ok_reg;

  always @(posedge clk) begin
    bit chain_ok;
    reg [BUF_W-1:0] buffer;

    handout_seen_reg <= ab_fire;
    handout_ok_reg   <= !held[ab_buffer];
    read_seen_reg    <= nb_rsp_valid && !nb_rsp_error && expected.size() != 0;
    read_ok_reg      <= expected.size() != 0 && nb_rsp_next == expected[0];
    count_seen_reg   <= !in_reset && counting && init_done && !fatal && !dropped && !walk_drop;
    count_ok_reg     <= int'(free_count) + held_lag == TOTAL;

    if (in_reset) begin
      for (int index = 0; index < TOTAL; index++) held[index] = 1'b0;
      held_total = 0;
      held_lag = 0;
      counting = 1'b0;
      dropped = 1'b0;
      expected.delete();
      return_seen_reg <= 1'b0;
    end else begin
      held_lag = held_total;
      counting = init_done;
      if (walk_drop) dropped = 1'b1;

      if (nb_rsp_valid && expected.size() != 0) void'(expected.pop_front());
      if (nb_fire) expected.push_back(link[nb_req_buffer]);

      // Clear every buffer of a returned chain, and note one that was not held
      chain_ok = 1'b1;
      if (cr_fire) begin
        buffer = cr_head;
        for (int step = 0; step < int'(cr_count); step++) begin
          if (!held[buffer]) chain_ok = 1'b0;
          held[buffer] = 1'b0;
          buffer = link[buffer];
        end
        held_total -= int'(cr_count);
      end
      return_seen_reg <= cr_fire;
      return_ok_reg   <= chain_ok;

      if (lw_fire) link[lw_buffer] = lw_next;
      if (ab_fire) begin
        held[ab_buffer] = 1'b1;
        held_total++;
        handouts++;
      end
    end
  end

  // Check ownership, the free count and the links read back
  buffer_not_held :
  assert property (@(posedge clk) disable iff (in_reset) handout_seen_reg |-> handout_ok_reg);

  chain_of_held_buffers :
  assert property (@(posedge clk) disable iff (in_reset) return_seen_reg |-> return_ok_reg);

  free_plus_held :
  assert property (@(posedge clk) disable iff (in_reset) count_seen_reg |-> count_ok_reg);

  link_read_back :
  assert property (@(posedge clk) disable iff (in_reset) read_seen_reg |-> read_ok_reg);

  final $display("mtm_alloc_formal_sva: %0d handouts checked", handouts);

endmodule

bind mtm_alloc mtm_alloc_formal_sva #(.BUF_W(BUF_W)) u_mtm_alloc_formal_sva (.*);
