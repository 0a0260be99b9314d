// Scheduler round-robin arbiter

module mtm_sched_arb #(
    parameter integer N = 32
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [N-1:0] req,
    input  wire         advance,
    output wire [N-1:0] grant
);

  localparam integer LEVELS = (N > 1) ? $clog2(N) : 1;

  // Bits at and above the next requester in turn
  reg  [N-1:0] mask_reg;

  wire [N-1:0] masked = req & mask_reg;
  wire         masked_any = |masked;

  // Mark the bits above the lowest request, in log steps rather than a carry chain, once
  // for the masked requests and once for all of them
  wire [N-1:0] masked_above            [0:LEVELS];
  wire [N-1:0] req_above               [0:LEVELS];

  assign masked_above[0] = masked << 1;
  assign req_above[0]    = req << 1;

  genvar level;
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      assign masked_above[level+1] = masked_above[level] | (masked_above[level] << (1 << level));
      assign req_above[level+1]    = req_above[level] | (req_above[level] << (1 << level));
    end
  endgenerate

  wire [N-1:0] above = masked_any ? masked_above[LEVELS] : req_above[LEVELS];

  assign grant = (masked_any ? masked : req) & ~above;

  // Move past the granted requester
  always @(posedge clk) begin
    if (!rst_n) begin
      mask_reg <= {N{1'b1}};
    end else if (advance && (|req)) begin
      mask_reg <= above;
    end
  end

endmodule
