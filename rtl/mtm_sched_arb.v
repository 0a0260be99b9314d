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

  // Next requester in turn, and the bits at and above it. A pointer that wraps to 0
  // after the last requester gives the same grants as an empty mask.
  reg  [LEVELS-1:0] next_reg;
  wire [     N-1:0] mask = {N{1'b1}} << next_reg;

  wire [     N-1:0] masked = req & mask;
  wire              masked_any = |masked;

  // Mark the bits above the lowest request, in log steps rather than a carry chain, once
  // for the masked requests and once for all of them
  wire [     N-1:0] masked_above                 [0:LEVELS];
  wire [     N-1:0] req_above                    [0:LEVELS];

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
  reg [LEVELS-1:0] grant_index;
  integer index;

  always @(*) begin
    grant_index = {LEVELS{1'b0}};
    for (index = 0; index < N; index = index + 1) begin
      grant_index = grant_index | ({LEVELS{grant[index]}} & index[LEVELS-1:0]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      next_reg <= {LEVELS{1'b0}};
    end else if (advance && (|req)) begin
      next_reg <= grant_index + 1'b1;
    end
  end

endmodule
