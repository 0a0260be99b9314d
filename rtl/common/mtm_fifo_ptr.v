// FIFO pointers and fill

module mtm_fifo_ptr #(
    parameter integer DEPTH   = 4,
    parameter integer PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    parameter integer COUNT_W = $clog2(DEPTH + 1)
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               push,
    input  wire               pop,
    input  wire               read_step,
    output wire [  PTR_W-1:0] write_ptr,
    output wire [  PTR_W-1:0] read_ptr,
    output wire [COUNT_W-1:0] count,
    output wire               full,
    output wire               filled
);

  localparam integer LAST_INDEX = DEPTH - 1;
  localparam [PTR_W-1:0] LAST_SLOT = LAST_INDEX[PTR_W-1:0];
  localparam [COUNT_W-1:0] FULL_COUNT = DEPTH[COUNT_W-1:0];

  reg [PTR_W-1:0] write_ptr_reg;
  reg [PTR_W-1:0] read_ptr_reg;
  reg [COUNT_W-1:0] count_reg;
  reg full_reg;
  reg filled_reg;

  wire [PTR_W-1:0] write_ptr_next = (write_ptr_reg == LAST_SLOT) ? {PTR_W{1'b0}} : write_ptr_reg + 1'b1;
  wire [PTR_W-1:0] read_ptr_next = (read_ptr_reg == LAST_SLOT) ? {PTR_W{1'b0}} : read_ptr_reg + 1'b1;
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
      filled_reg    <= 1'b0;
    end else begin
      if (push) begin
        write_ptr_reg <= write_ptr_next;
      end
      if (read_step) begin
        read_ptr_reg <= read_ptr_next;
      end
      count_reg  <= count_next;
      full_reg   <= (count_next == FULL_COUNT);
      filled_reg <= (count_next != {COUNT_W{1'b0}});
    end
  end

  assign write_ptr = write_ptr_reg;
  assign read_ptr  = read_ptr_reg;
  assign count     = count_reg;
  assign full      = full_reg;
  assign filled    = filled_reg;

endmodule
