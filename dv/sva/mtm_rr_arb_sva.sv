// Round-robin arbiter checker

module mtm_rr_arb_sva #(
    parameter integer N = 4
) (
    input wire         clk,
    input wire         rst_n,
    input wire [N-1:0] req,
    input wire [N-1:0] grant,
    input wire         advance
);

  `include "mtm_sva.vh"

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (reset_window);

  // Check the grant
  grant_one_hot :
  assert property ($onehot0(grant));

  grant_to_requester :
  assert property ((grant & ~req) == '0);

  grant_when_requested :
  assert property (req != '0 |-> grant != '0);

  // Cover a held grant and a full request vector
  grant_held_seen :
  cover property (grant != '0 && !advance ##1 $stable(grant) && grant != '0);

  all_requesting_seen :
  cover property (&req && advance);

endmodule

bind mtm_rr_arb mtm_rr_arb_sva #(
    .N(N)
) u_mtm_rr_arb_sva (
    .clk    (clk),
    .rst_n  (rst_n),
    .req    (req),
    .grant  (grant),
    .advance(advance)
);
