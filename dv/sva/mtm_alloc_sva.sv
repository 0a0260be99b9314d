// Buffer allocator checks

module mtm_alloc_sva #(
    parameter BUF_W = 15
) (
    input wire             clk,
    input wire             rst_n,
    input wire             dp_rst,
    input wire             init_done,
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
    input wire [BUF_W-1:0] cr_tail,
    input wire             cr_tail_valid,
    input wire             nb_req_valid,
    input wire             nb_req_ready,
    input wire [BUF_W-1:0] nb_req_buffer,
    input wire             nb_rsp_valid,
    input wire             grant_next,
    input wire             grant_link,
    input wire             grant_list,
    input wire             grant_walk,
    input wire             walk_busy_reg,
    input wire [      5:0] walk_left_reg,
    input wire [      5:0] walk_count_reg,
    input wire             offer_valid_reg,
    input wire             list_in_ready,
    input wire [BUF_W-1:0] offer_head_reg,
    input wire [BUF_W-1:0] offer_tail_reg,
    input wire [      5:0] offer_count_reg,
    input wire             list_access_valid
);

  `include "mtm_sva.vh"

  localparam int TOTAL = 1 << BUF_W;

  // Extend the datapath reset by a cycle, so that no check starts in the reset cycle
  reg dp_rst_seen;
  always @(posedge clk) dp_rst_seen <= dp_rst;
  wire in_reset = reset_window || dp_rst || dp_rst_seen;

  // Hold payloads while a transfer waits
  ab_stable :
  assert property (@(posedge clk) disable iff (in_reset)
      ab_valid && !ab_ready |=> ab_valid && $stable(
      ab_buffer
  ));
  lw_stable :
  assert property (@(posedge clk) disable iff (in_reset)
      lw_valid && !lw_ready |=> lw_valid && $stable(
      lw_buffer
  ) && $stable(
      lw_next
  ));
  cr_stable :
  assert property (@(posedge clk) disable iff (in_reset)
      cr_valid && !cr_ready |=> cr_valid && $stable(
      cr_head
  ) && $stable(
      cr_count
  ) && $stable(
      cr_tail
  ) && $stable(
      cr_tail_valid
  ));
  nb_stable :
  assert property (@(posedge clk) disable iff (in_reset)
      nb_req_valid && !nb_req_ready |=> nb_req_valid && $stable(
      nb_req_buffer
  ));

  // Hold a chain offered to the free list until the list takes it
  offer_stable :
  assert property (@(posedge clk) disable iff (in_reset)
      offer_valid_reg && !list_in_ready |=> offer_valid_reg && $stable(
      offer_head_reg
  ) && $stable(
      offer_tail_reg
  ) && $stable(
      offer_count_reg
  ));
  offer_not_empty :
  assert property (@(posedge clk) disable iff (in_reset) offer_valid_reg |-> offer_count_reg != 0);

  // Grant the link RAM to one requester at a time
  one_grant :
  assert property (@(posedge clk) disable iff (in_reset) $onehot0(
      {grant_next, grant_link, grant_list, grant_walk}
  ));

  // Keep link writes behind queued free-list requests
  link_write_behind_list :
  assert property (@(posedge clk) disable iff (in_reset) grant_link |-> !list_access_valid);

  // Take nothing before the free list is threaded
  quiet_before_init :
  assert property (@(posedge clk) disable iff (in_reset)
      !init_done |-> !(ab_valid && ab_ready) && !lw_ready && !cr_ready && !nb_req_ready);

  // Keep the counts in range
  free_in_range :
  assert property (@(posedge clk) disable iff (in_reset) int'(free_count) <= TOTAL);
  chain_not_empty :
  assert property (@(posedge clk) disable iff (in_reset) cr_valid |-> cr_count != 0);
  walk_in_range :
  assert property (@(posedge clk) disable iff (in_reset)
      walk_busy_reg |-> walk_left_reg < walk_count_reg);

  // Answer every next-buffer read exactly once and in order
  int unsigned nb_open;
  always @(posedge clk) begin
    if (!rst_n || dp_rst) begin
      nb_open <= 0;
    end else begin
      nb_open <= nb_open + (nb_req_valid && nb_req_ready) - nb_rsp_valid;
    end
  end

  nb_no_extra_response :
  assert property (@(posedge clk) disable iff (in_reset) nb_rsp_valid |-> nb_open != 0);
  nb_bounded :
  assert property (@(posedge clk) disable iff (in_reset) nb_open <= 4);

endmodule

bind mtm_alloc mtm_alloc_sva #(.BUF_W(BUF_W)) u_alloc_sva (.*);
