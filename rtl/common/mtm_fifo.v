// Synchronous FIFO in flops

module mtm_fifo #(
    parameter integer WIDTH   = 32,
    parameter integer DEPTH   = 4,
    parameter integer PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    parameter integer COUNT_W = $clog2(DEPTH + 1)
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               s_valid,
    output wire               s_ready,
    input  wire [  WIDTH-1:0] s_data,
    output wire               m_valid,
    input  wire               m_ready,
    output wire [  WIDTH-1:0] m_data,
    output wire [COUNT_W-1:0] count
);

  reg [WIDTH-1:0] slot[0:DEPTH-1];
  wire [PTR_W-1:0] write_ptr;
  wire [PTR_W-1:0] read_ptr;
  wire full;
  wire filled;

  wire push = s_valid && !full;
  wire pop = filled && m_ready;

  mtm_fifo_ptr #(
      .DEPTH  (DEPTH),
      .PTR_W  (PTR_W),
      .COUNT_W(COUNT_W)
  ) u_ptr (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .pop      (pop),
      .read_step(pop),
      .write_ptr(write_ptr),
      .read_ptr (read_ptr),
      .count    (count),
      .full     (full),
      .filled   (filled)
  );

  // Store data
  always @(posedge clk) begin
    if (push) begin
      slot[write_ptr] <= s_data;
    end
  end

  assign s_ready = !full;
  assign m_valid = filled;
  assign m_data  = slot[read_ptr];

endmodule
