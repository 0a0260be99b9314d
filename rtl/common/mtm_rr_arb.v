// Round-robin arbiter

module mtm_rr_arb #(
    parameter integer N = 4
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [N-1:0] req,
    output wire [N-1:0] grant,
    input  wire         advance
);

  // Bits at and above the next requester in turn
  reg  [N-1:0] mask_reg;

  wire [N-1:0] masked = req & mask_reg;
  wire [N-1:0] masked_first = masked & (~masked + 1'b1);
  wire [N-1:0] req_first = req & (~req + 1'b1);

  assign grant = (masked != {N{1'b0}}) ? masked_first : req_first;

  // Move past the granted requester
  always @(posedge clk) begin
    if (!rst_n) begin
      mask_reg <= {N{1'b1}};
    end else if (advance && grant != {N{1'b0}}) begin
      mask_reg <= ~(grant | (grant - 1'b1));
    end
  end

endmodule
