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

  localparam integer LAST_INDEX = DEPTH - 1;
  localparam [PTR_W-1:0] LAST_SLOT = LAST_INDEX[PTR_W-1:0];
  localparam [COUNT_W-1:0] FULL_COUNT = DEPTH[COUNT_W-1:0];

  reg [WIDTH-1:0] slot[0:DEPTH-1];
  reg [PTR_W-1:0] write_ptr_reg;
  reg [PTR_W-1:0] read_ptr_reg;
  reg [COUNT_W-1:0] count_reg;
  reg full_reg;
  reg valid_reg;

  wire push = s_valid && !full_reg;
  wire pop = valid_reg && m_ready;

  wire    [  PTR_W-1:0] write_ptr_next = (write_ptr_reg == LAST_SLOT) ? {PTR_W{1'b0}} : write_ptr_reg + 1'b1;
  wire    [  PTR_W-1:0] read_ptr_next = (read_ptr_reg == LAST_SLOT) ? {PTR_W{1'b0}} : read_ptr_reg + 1'b1;
  reg [COUNT_W-1:0] count_next;

  always @(*) begin
    count_next = count_reg;
    if (push && !pop) begin
      count_next = count_reg + 1'b1;
    end else if (pop && !push) begin
      count_next = count_reg - 1'b1;
    end
  end

  // Update pointers and flags
  always @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_reg <= {PTR_W{1'b0}};
      read_ptr_reg  <= {PTR_W{1'b0}};
      count_reg     <= {COUNT_W{1'b0}};
      full_reg      <= 1'b0;
      valid_reg     <= 1'b0;
    end else begin
      if (push) begin
        write_ptr_reg <= write_ptr_next;
      end
      if (pop) begin
        read_ptr_reg <= read_ptr_next;
      end
      count_reg <= count_next;
      full_reg  <= (count_next == FULL_COUNT);
      valid_reg <= (count_next != {COUNT_W{1'b0}});
    end
  end

  // Store data
  always @(posedge clk) begin
    if (push) begin
      slot[write_ptr_reg] <= s_data;
    end
  end

  assign s_ready = !full_reg;
  assign m_valid = valid_reg;
  assign m_data  = slot[read_ptr_reg];
  assign count   = count_reg;

endmodule
